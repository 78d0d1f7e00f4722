+define+SPH_BUILD_SMALL
rtl/sph_pkg.sv
rtl/sph_flush_stage.sv
rtl/sph_commit_stage.sv
rtl/sph_wdrr_arb.sv
rtl/sph_issue_pkg.sv
rtl/sph_issue_decode_pkg.sv
rtl/sph_issue_decode_arith.sv
rtl/sph_issue_decode_opv.sv
rtl/sph_issue_decode_cfg.sv
rtl/sph_issue_decode_mem.sv
rtl/sph_issue_decode.sv
rtl/sph_issue_ctx.sv
rtl/sph_issue_rename.sv
rtl/sph_issue.sv
rtl/sph_rs_pkg.sv
rtl/sph_rs_entry.sv
rtl/sph_rs_age.sv
rtl/sph_rs_select.sv
rtl/sph_rs_quota.sv
rtl/sph_rs_bank.sv
rtl/sph_ram_1r1w.sv
rtl/sph_lg_pkg.sv
rtl/sph_lzc.sv
rtl/sph_incr.sv
rtl/sph_lg_fma.sv
rtl/sph_lg_fpu.sv
rtl/sph_lg_fmisc_to_int.sv
rtl/sph_lg_fmisc_to_fp.sv
rtl/sph_lg_fmisc_elem.sv
rtl/sph_lg_fmisc.sv
rtl/sph_lg_mul.sv
rtl/sph_lg_alu_body.sv
rtl/sph_lg_alu.sv
rtl/sph_lg_vrf.sv
rtl/sph_lg_collector.sv
rtl/sph_lg_load_row.sv
rtl/sph_lg_xfer.sv
rtl/sph_lg_scoreboard.sv
rtl/sph_lane_group.sv
rtl/sph_xlu_pkg.sv
rtl/sph_xlu_reduce.sv
rtl/sph_xlu_fred.sv
rtl/sph_xlu_fnode.sv
rtl/sph_xlu_ftree.sv
rtl/sph_xlu_ffold.sv
rtl/sph_xlu_scalar.sv
rtl/sph_xlu_gather.sv
rtl/sph_xlu_cmp.sv
rtl/sph_xlu_job.sv
rtl/sph_xlu_wq.sv
rtl/sph_xlu_report.sv
rtl/sph_xlu.sv
rtl/sph_isc_layer.sv
rtl/sph_isc.sv
rtl/sph_lsq_pkg.sv
rtl/sph_lsq_st_pkg.sv
rtl/sph_lsq_moq_walk.sv
rtl/sph_lsq_moq.sv
rtl/sph_lsq_agen.sv
rtl/sph_lsq_rdidx.sv
rtl/sph_lsq_rdsort.sv
rtl/sph_lsq_rdmask.sv
rtl/sph_lsq_rdrow.sv
rtl/sph_lsq_rdorder.sv
rtl/sph_lsq_rdport.sv
rtl/sph_lsq_xbar.sv
rtl/sph_lsq_stchk.sv
rtl/sph_lsq_sdb_ram.sv
rtl/sph_lsq_sdb.sv
rtl/sph_lsq_drain_grp.sv
rtl/sph_lsq_drain_post.sv
rtl/sph_lsq_drain.sv
rtl/sph_lsq_wrport.sv
rtl/sph_lsq_intake.sv
rtl/sph_lsq_report.sv
rtl/sph_lsq.sv
rtl/sph_ctu_rob.sv
rtl/sph_ctu.sv
rtl/sph_cfg_ctx.sv
rtl/sph_cfg.sv
rtl/sph_vpu.sv
