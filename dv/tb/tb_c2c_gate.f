-GBUILD=1
+define+AZD_TB_C2C
+define+AZD_TB_PORTS_ONLY
# the synthesized C2C top, its cell and RAM models are given on the command line
dv/tb/azd_tb.vlt
--output-groups 0
-Irtl/include
-Idv/tb
dv/tb/azd_tb_pkg.sv
dv/tb/azd_ref_pkg.sv
dv/tb/azd_phy_model.sv
dv/tb/azd_lane_mon.sv
dv/tb/azd_lane_gen.sv
dv/tb/azd_beat_dec.sv
dv/tb/azd_axis_src.sv
dv/tb/azd_axis_sink.sv
dv/tb/azd_apb_master.sv
dv/tb/azd_axi_master.sv
dv/tb/azd_axi_slave.sv
dv/tb/azd_db_model.sv
dv/tb/azd_oob_model.sv
dv/tb/azd_tb_side.sv
dv/tb/tb.sv
