[tasks]
full
ci

[options]
mode bmc
full: depth 920
full: timeout 3000
ci: depth 24
ci: timeout 900

[engines]
smtbmc yices

[script]
read_rtlil ct_model.il
prep -top msl_ct_miter

[files]
ct_model.il
