rtl/afa_pkg.sv
rtl/if/afa_adm_if.sv
rtl/if/afa_cevt_if.sv
rtl/if/afa_ctl_if.sv
rtl/if/afa_deq_if.sv
rtl/if/afa_enq_if.sv
rtl/if/afa_group_if.sv
rtl/if/afa_head_if.sv
rtl/if/afa_icell_if.sv
rtl/if/afa_lrx_if.sv
rtl/if/afa_ltx_if.sv
rtl/if/afa_txcell_if.sv
rtl/if/afa_peer_if.sv
rtl/if/afa_pick_if.sv
rtl/if/afa_qevt_if.sv
rtl/if/afa_rdesc_if.sv
rtl/if/afa_aged_if.sv
rtl/if/afa_reach_if.sv
rtl/if/afa_route_if.sv
rtl/if/afa_reg_if.sv
rtl/if/afa_rel_if.sv
rtl/if/afa_police_if.sv
rtl/if/afa_rxcell_if.sv
rtl/lib/afa_ram_1r1w.sv
rtl/lib/afa_ram_1rw.sv
rtl/lib/afa_sync.sv
rtl/lib/afa_secded_enc.sv
rtl/lib/afa_secded_dec.sv
rtl/afa_csr_apb.sv
rtl/afa_csr_core.sv
rtl/afa_csr.sv
rtl/afa_ebuf_pkg.sv
rtl/afa_ebuf_fifo.sv
rtl/afa_ebuf_free.sv
rtl/afa_ebuf_data.sv
rtl/afa_ebuf_ptr.sv
rtl/afa_ebuf_police.sv
rtl/afa_ebuf_release.sv
rtl/afa_ebuf_queue.sv
rtl/afa_ebuf_early_slot.sv
rtl/afa_ebuf_early.sv
rtl/afa_ebuf_read.sv
rtl/afa_ebuf_out.sv
rtl/afa_ebuf_regs.sv
rtl/afa_ebuf.sv
rtl/afa_esched_pkg.sv
rtl/afa_esched_shaper.sv
rtl/afa_esched_return.sv
rtl/afa_esched_list.sv
rtl/afa_esched_trip.sv
rtl/afa_esched_bank.sv
rtl/afa_esched_lane.sv
rtl/afa_esched_flow.sv
rtl/afa_esched_cell.sv
rtl/afa_esched_regs.sv
rtl/afa_esched.sv
rtl/afa_ibuf_pkg.sv
rtl/afa_ibuf_free.sv
rtl/afa_ibuf_data.sv
rtl/afa_ibuf_ptr.sv
rtl/afa_ibuf_enq.sv
rtl/afa_ibuf_deq.sv
rtl/afa_ibuf_flush.sv
rtl/afa_ibuf.sv
rtl/afa_isched_pkg.sv
rtl/if/afa_issue_if.sv
rtl/afa_isched_wrr.sv
rtl/afa_isched_find.sv
rtl/afa_isched_credit.sv
rtl/afa_isched_queue.sv
rtl/afa_isched_age.sv
rtl/afa_isched_start.sv
rtl/afa_isched_mcast.sv
rtl/afa_isched_slots.sv
rtl/afa_isched_issue.sv
rtl/afa_isched.sv
rtl/afa_link_tx.sv
rtl/afa_link_rx.sv
rtl/afa_link_asm.sv
rtl/afa_link.sv
rtl/afa_pkt_in_sysport.sv
rtl/afa_pkt_in_segment.sv
rtl/afa_pkt_in_crc.sv
rtl/afa_pkt_in.sv
rtl/afa_reach.sv
rtl/afa_reorder_pkg.sv
rtl/afa_reorder_store.sv
rtl/afa_reorder_decide.sv
rtl/afa_reorder_timer.sv
rtl/afa_reorder_mcast.sv
rtl/afa_reorder_slice.sv
rtl/afa_reorder.sv
rtl/afa_req_build.sv
rtl/afa_req.sv
rtl/afa_rxarb_skid.sv
rtl/afa_rxarb_queue.sv
rtl/afa_rxarb.sv
rtl/afa_spray_data.sv
rtl/afa_spray_ctrl.sv
rtl/afa_spray_loop.sv
rtl/afa_spray.sv
rtl/afa_top.sv
