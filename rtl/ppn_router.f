rtl/router/ppn_router_arb.sv
rtl/router/ppn_router_input.sv
rtl/router/ppn_router_alloc.sv
rtl/router/ppn_router_output.sv
rtl/router/ppn_router.sv
