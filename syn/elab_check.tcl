yosys hierarchy -check -top gsl_top
yosys proc
yosys opt_clean
yosys check -assert -noinit
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
