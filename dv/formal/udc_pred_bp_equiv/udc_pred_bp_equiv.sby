[tasks]
prove
pdr
bmc
cover

[options]
prove: mode prove
prove: depth 2
pdr: mode prove
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 16
multiclock off

[engines]
prove: smtbmc bitwuzla
pdr: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
~cover: read_slang -D FORMAL --top udc_pred_bp_equiv udc_pkg.sv udc_pred_bp_old.sv udc_pred_bp.sv udc_pred_bp_equiv.sv
cover: read_slang -D FORMAL -D COVER --top udc_pred_bp_equiv udc_pkg.sv udc_pred_bp_old.sv udc_pred_bp.sv udc_pred_bp_equiv.sv
prep -top udc_pred_bp_equiv

[files]
udc_pkg.sv
udc_pred_bp_old.sv
udc_pred_bp.sv
udc_pred_bp_equiv.sv
