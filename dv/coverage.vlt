`verilator_config
// Lines and branches count in the design only; the testbench cover groups still count
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
