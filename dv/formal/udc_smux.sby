[tasks]
free
eager

[options]
mode bmc
free: depth 12
eager: depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
free: read_slang -D FORMAL --top udc_smux_formal udc_pkg.sv udc_ram_pkg.sv udc_ram_1r1w.sv udc_smux_fifo.sv udc_smux.sv udc_formal_cfg_pkg.sv udc_smux_formal.sv
eager: read_slang -D FORMAL -G Eager=1 --top udc_smux_formal udc_pkg.sv udc_ram_pkg.sv udc_ram_1r1w.sv udc_smux_fifo.sv udc_smux.sv udc_formal_cfg_pkg.sv udc_smux_formal.sv
prep -top udc_smux_formal

[files]
rtl/udc_pkg.sv
rtl/udc_ram_pkg.sv
rtl/udc_ram_1r1w.sv
rtl/udc_smux_fifo.sv
rtl/udc_smux.sv
dv/formal/udc_formal_cfg_pkg.sv
dv/formal/udc_smux_formal.sv
