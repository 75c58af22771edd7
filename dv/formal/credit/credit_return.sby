# seconds 80
[options]
timeout 600
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang gsl_credit.v credit_return.sv -G COHERENT=1 --top credit_return
prep -top credit_return

[files]
rtl/gsl_defs.vh
rtl/gsl_credit.v
dv/formal/credit/credit_return.sv
