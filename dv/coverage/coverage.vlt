`verilator_config

// testbench, bus-functional models and monitors are not part of the product
coverage_off -file "*dv/bfm/*"
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"

// generated constant tables hold one case arm per entry, and the entries are data rather than logic
coverage_off -file "*rtl/front/bnc_sincos_table.sv"
coverage_off -file "*rtl/front/bnc_chest_deficit.sv"
coverage_off -file "*rtl/lib/bnc_recip_seed.sv"
