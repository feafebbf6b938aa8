-f rtl/ppn_router.f
-f rtl/ppn_guard.f
dv/formal/ppn_formal_router.sv
dv/formal/ppn_formal_guard.sv
dv/formal/ppn_formal_mesh.sv
dv/unit/formal_sim/tb_formal_sim.sv
