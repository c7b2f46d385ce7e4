[tasks]
free
eager

[options]
mode bmc
free: depth 16
eager: depth 60
multiclock off

[engines]
smtbmc bitwuzla

[script]
free: read_slang -D FORMAL --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_rc_formal.sv
eager: read_slang -D FORMAL -G Eager=1 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_rc_formal.sv
prep -top udc_rc_formal

[files]
rtl/udc_pkg.sv
rtl/udc_rc_pkg.sv
rtl/udc_rate_seq.sv
rtl/udc_rc_set.sv
rtl/udc_rc.sv
dv/formal/udc_formal_cfg_pkg.sv
dv/formal/udc_rc_formal.sv
