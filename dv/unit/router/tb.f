dv/unit/router/tb_router.sv
