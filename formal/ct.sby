[tasks]
full
ci
leak

[options]
full: mode prove
full: depth 1
full: timeout 3000
ci: mode bmc
ci: depth 12
ci: timeout 1500
leak: mode bmc
leak: depth 4
leak: timeout 900
skip_prep on

[engines]
full: smtbmc bitwuzla
ci: smtbmc yices
leak: smtbmc yices

[script]
full: read_rtlil ct_induct.il
ci: read_rtlil ct_model.il
leak: read_rtlil ct_induct.il
full: setundef -undriven -zero
leak: setundef -undriven -zero
full: opt_clean
leak: opt_clean

[files]
full: ct_induct.il
ci: ct_model.il
leak: ct_induct.il
