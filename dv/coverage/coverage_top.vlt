`verilator_config

// The top testbench counts lines and branches of ppn_top and ppn_tile only. Every other unit
// is counted by its own unit test, and instrumenting sixteen copies of each unit makes the
// generated C++ too large to compile in CI. The cover points of tb_cover.sv stay on.
coverage_off -file "dv/*"
coverage_off -file "rtl/agree/*"
coverage_off -file "rtl/common/*"
coverage_off -file "rtl/diag/*"
coverage_off -file "rtl/guard/*"
coverage_off -file "rtl/mon/*"
coverage_off -file "rtl/ni/*"
coverage_off -file "rtl/pwr/*"
coverage_off -file "rtl/recover/*"
coverage_off -file "rtl/regs/*"
coverage_off -file "rtl/router/*"
coverage_off -file "rtl/sched/*"
coverage_off -file "rtl/time/*"
