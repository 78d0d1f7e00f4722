rtl/sph_pkg.sv
rtl/sph_lsq_pkg.sv
rtl/sph_lsq_st_pkg.sv
rtl/sph_wdrr_arb.sv
rtl/sph_ram_1r1w.sv
rtl/models/fakeregfile_128x64.sv
rtl/sph_isc_layer.sv
rtl/sph_isc.sv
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
rtl/check/sph_isc_check.sv
rtl/check/sph_lsq_check.sv
rtl/check/sph_lsq_moq_check.sv
rtl/check/sph_lsq_drain_check.sv
rtl/check/sph_lsq_drain_grp_check.sv
rtl/check/sph_lsq_wrport_check.sv
rtl/check/sph_lsq_sdb_check.sv
rtl/check/sph_lsq_sdb_credit_check.sv
dv/unit/lsq_load/sph_lsq_load_tb.sv
