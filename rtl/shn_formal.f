+incdir+rtl/include
rtl/pkg/shn_cfg_pkg_formal.sv
rtl/pkg/shn_pkg.sv
rtl/lib/shn_fifo.sv
rtl/lib/shn_rst_sync.sv
rtl/lib/shn_ram_1p.sv
rtl/lib/shn_ram_1r1w.sv
rtl/core/shn_axi_master.sv
rtl/core/shn_axi_wbb.sv
rtl/core/shn_databuf.sv
rtl/core/shn_egress.sv
rtl/core/shn_hazard.sv
rtl/core/shn_ingress.sv
rtl/core/shn_maint.sv
rtl/core/shn_maint_ctrl.sv
rtl/core/shn_rsp_rx.sv
rtl/core/shn_secded_dec.sv
rtl/core/shn_secded_enc.sv
rtl/core/shn_sf_check.sv
rtl/core/shn_sf_decide.sv
rtl/core/shn_sf_lru.sv
rtl/core/shn_sf_maint.sv
rtl/core/shn_sf_pipe.sv
rtl/core/shn_sf_victim.sv
rtl/core/shn_sf_wq.sv
rtl/core/shn_slice_hash.sv
rtl/core/shn_snoop.sv
rtl/core/shn_tracker.sv
rtl/core/shn_tracker_arb.sv
rtl/core/shn_tracker_fields.sv
rtl/core/shn_tracker_rr.sv
rtl/core/shn_tracker_table.sv
rtl/top/shn_slice.sv
rtl/top/shn_top.sv
