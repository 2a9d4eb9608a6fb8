+incdir+rtl/include
rtl/common/vhn_fifo.v
rtl/common/vhn_onehot_enc.v
rtl/common/vhn_onehot_mux.v
rtl/common/vhn_ram_1r1w.v
rtl/common/vhn_ram_sp.v
rtl/common/vhn_rr_arb.v
rtl/common/vhn_rst_sync.v
rtl/common/vhn_secded_dec.v
rtl/common/vhn_secded_enc.v
rtl/ingress/vhn_ingress.v
rtl/ingress/vhn_ingress_rsp_buf.v
rtl/egress/vhn_egress.v
rtl/addr_map/vhn_addr_map.v
rtl/tracker/vhn_tracker.v
rtl/tracker/vhn_trk_alloc.v
rtl/tracker/vhn_trk_chain.v
rtl/tracker/vhn_trk_entry.v
rtl/tracker/vhn_trk_fields.v
rtl/tracker/vhn_trk_lanes.v
rtl/tracker/vhn_trk_order.v
rtl/tracker/vhn_trk_outcome.v
rtl/tracker/vhn_trk_pick.v
rtl/tracker/vhn_trk_pick_sweep.v
rtl/tracker/vhn_trk_result.v
rtl/tracker/vhn_trk_rsp.v
rtl/pf/vhn_pf.v
rtl/pf/vhn_pf_pend.v
rtl/pf/vhn_pf_room.v
rtl/bie/vhn_bie.v
rtl/bie/vhn_bie_victim.v
rtl/probe/vhn_probe.v
rtl/mem/vhn_mem.v
rtl/mem/vhn_mem_wbuf.v
rtl/databuf/vhn_databuf.v
rtl/atomic_io/vhn_atomic_io.v
rtl/reconfig/vhn_rcfg_cmd.v
rtl/reconfig/vhn_rcfg_err.v
rtl/reconfig/vhn_rcfg_socket.v
rtl/reconfig/vhn_rcfg_sweep.v
rtl/reconfig/vhn_reconfig.v
rtl/ras/vhn_ras.v
rtl/ras/vhn_ras_age.v
rtl/ras/vhn_ras_timer.v
rtl/regs/vhn_regs.v
rtl/regs/vhn_perf.v
rtl/top/vhn_top.v
