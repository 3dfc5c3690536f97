# the color-flow block's files that rtl/das.f, which the test runner reads first, does not list
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/das/model
rtl/cfi_pkg.sv
rtl/cfi_ctrl_coef.sv
rtl/cfi_ctrl.sv
rtl/cfi_ingest.sv
rtl/cfi_corner_turn.sv
rtl/cfi_postproc.sv
rtl/cfi_aw_planner.sv
rtl/cfi_axi_writer.sv
rtl/cfi_out_stage.sv
rtl/cfi_wf_mult.sv
rtl/cfi_wf_proj.sv
rtl/cfi_wf_sub.sv
rtl/cfi_wall_filter.sv
rtl/cfi_autocorr.sv
rtl/cfi_sa_pkg.sv
rtl/cfi_sa_runsum.sv
rtl/cfi_sa_axial.sv
rtl/cfi_sa_lateral.sv
rtl/cfi_spatial_avg.sv
rtl/cfi_est_tables_pkg.sv
rtl/cfi_est_delay.sv
rtl/cfi_est_lzc.sv
rtl/cfi_est_recip.sv
rtl/cfi_est_phase.sv
rtl/cfi_est_power.sv
rtl/cfi_est_variance.sv
rtl/cfi_estimator.sv
rtl/cfi_top.sv
dv/model/cfi_model_pkg.sv
dv/tb/cfi_tb_if.sv
dv/tb/cfi_tb_pkg.sv
dv/das/model/cfi_das_model_pkg.sv
dv/das/chain/tb_das_chain.sv
