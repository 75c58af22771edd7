# seconds 50
[options]
timeout 600
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . credit_check.sv gsl_credit.v --top credit_check -G COHERENT=1 -G CHANNEL=4
prep -top credit_check

[files]
rtl/gsl_defs.vh
dv/formal/credit/credit_check.sv
rtl/gsl_credit.v
