rtl/check/sph_isc_check.sv
rtl/check/sph_xlu_check.sv
rtl/check/sph_issue_check.sv
rtl/check/sph_issue_ctx_check.sv
rtl/check/sph_ctu_check.sv
rtl/check/sph_cfg_check.sv
rtl/check/sph_lane_group_check.sv
rtl/check/sph_lg_collector_check.sv
rtl/check/sph_rs_bank_check.sv
rtl/check/sph_lsq_check.sv
rtl/check/sph_lsq_moq_check.sv
rtl/check/sph_lsq_drain_check.sv
rtl/check/sph_lsq_drain_grp_check.sv
rtl/check/sph_lsq_moq_order_check.sv
rtl/check/sph_lsq_wrport_check.sv
rtl/check/sph_lsq_sdb_check.sv
rtl/check/sph_lsq_sdb_credit_check.sv
rtl/check/sph_lg_fpu_cover.sv
rtl/check/sph_vpu_cover.sv
formal/sph_wdrr_arb_props.sv
formal/sph_isc_props.sv
formal/sph_ctu_rob_props.sv
formal/sph_issue_rename_props.sv
