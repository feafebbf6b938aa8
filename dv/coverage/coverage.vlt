`verilator_config

// line and branch figures are taken over the rtl only; the cover points of tb_cover.sv stay on
coverage_off -file "dv/*"
