rtl/agree/ppn_agree_agent.sv
rtl/agree/ppn_agree_mgr.sv
