[tasks]
prove

[options]
mode prove
depth 2
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top udc_smux_order_formal udc_pkg.sv udc_smux_fifo_free.sv udc_smux.sv udc_formal_cfg_pkg.sv udc_smux_order_formal.sv
prep -top udc_smux_order_formal

[files]
rtl/udc_pkg.sv
dv/formal/udc_smux_fifo_free.sv
rtl/udc_smux.sv
dv/formal/udc_formal_cfg_pkg.sv
dv/formal/udc_smux_order_formal.sv
