[tasks]
part1 prove
part2 prove
part3 prove
part41 prove
part42 prove
part43 prove
part45 prove
part46 prove
part47 prove
part48 prove
part49 prove
part51 prove
part52 prove
part53 prove
part54 prove
part55 prove
part61 prove
part62 prove
part63 prove
free
eager

[options]
prove: mode prove
prove: depth 2
free: mode bmc
free: depth 16
eager: mode bmc
eager: depth 60
multiclock off

[engines]
smtbmc bitwuzla

[script]
part1: read_slang -D FORMAL -G Part=1 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part2: read_slang -D FORMAL -G Part=2 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part3: read_slang -D FORMAL -G Part=3 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part41: read_slang -D FORMAL -G Part=41 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part42: read_slang -D FORMAL -G Part=42 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part43: read_slang -D FORMAL -G Part=43 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part45: read_slang -D FORMAL -G Part=45 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part46: read_slang -D FORMAL -G Part=46 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part47: read_slang -D FORMAL -G Part=47 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part48: read_slang -D FORMAL -G Part=48 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part49: read_slang -D FORMAL -G Part=49 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part51: read_slang -D FORMAL -G Part=51 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part52: read_slang -D FORMAL -G Part=52 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part53: read_slang -D FORMAL -G Part=53 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part54: read_slang -D FORMAL -G Part=54 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part55: read_slang -D FORMAL -G Part=55 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part61: read_slang -D FORMAL -G Part=61 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part62: read_slang -D FORMAL -G Part=62 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
part63: read_slang -D FORMAL -G Part=63 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
free: read_slang -D FORMAL --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
eager: read_slang -D FORMAL -G Eager=1 --top udc_rc_formal udc_pkg.sv udc_rc_pkg.sv udc_rate_seq.sv udc_rc_set.sv udc_rc.sv udc_formal_cfg_pkg.sv udc_formal_claim.sv udc_rc_formal.sv
prep -top udc_rc_formal

[files]
rtl/udc_pkg.sv
rtl/udc_rc_pkg.sv
rtl/udc_rate_seq.sv
rtl/udc_rc_set.sv
rtl/udc_rc.sv
dv/formal/udc_formal_cfg_pkg.sv
dv/formal/udc_formal_claim.sv
dv/formal/udc_rc_formal.sv
