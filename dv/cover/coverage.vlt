`verilator_config
// Only the RTL is measured, so the testbenches and models are left uninstrumented
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tb_intra/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/model/*"
