rtl/mon/ppn_mon_pkg.sv
rtl/mon/ppn_mon_walk.sv
rtl/mon/ppn_mon_table.sv
rtl/mon/ppn_mon_report.sv
rtl/mon/ppn_mon.sv
