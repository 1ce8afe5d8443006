-f rtl/pmc_top.f
dv/loops/top/pmc_loop_apb.sv
dv/loops/top/pmc_loop_regulator.sv
dv/loops/top/pmc_loop_margin.sv
dv/loops/top/pmc_loop_clock_gen.sv
dv/loops/top/pmc_loop_thermal.sv
dv/loops/top/pmc_loop_activity.sv
dv/loops/top/pmc_loop_ldo.sv
dv/loops/top/pmc_loop_top_tb.sv
