`verilator_config

// Checkers, benches and the harness top are not counted
coverage_off -file "*/rtl/chk/*"
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/tb/udc_tb_top.sv"
