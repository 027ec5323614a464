[tasks]
full
ci
leak

[options]
mode bmc
full: depth 920
full: timeout 3000
ci: depth 12
ci: timeout 1500
leak: depth 4
leak: timeout 900
skip_prep on

[engines]
smtbmc yices

[script]
read_rtlil ct_model.il

[files]
ct_model.il
