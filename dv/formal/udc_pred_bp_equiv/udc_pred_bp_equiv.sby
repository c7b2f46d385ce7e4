[tasks]
prove
pdr
bmc

[options]
prove: mode prove
prove: depth 2
pdr: mode prove
bmc: mode bmc
bmc: depth 12
multiclock off

[engines]
prove: smtbmc bitwuzla
pdr: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top udc_pred_bp_equiv udc_pkg.sv udc_pred_bp_old.sv udc_pred_bp.sv udc_pred_bp_equiv.sv
prep -top udc_pred_bp_equiv

[files]
udc_pkg.sv
udc_pred_bp_old.sv
udc_pred_bp.sv
udc_pred_bp_equiv.sv
