[tasks]
full
ci

[options]
mode bmc
full: depth 920
full: timeout 3000
ci: depth 24
ci: timeout 900
skip_prep on

[engines]
smtbmc yices

[script]
read_rtlil ct_model.il

[files]
ct_model.il
