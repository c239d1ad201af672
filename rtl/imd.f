rtl/imd_pkg.sv
rtl/imd_fp_pkg.sv
rtl/imd_target_pkg.sv
rtl/imd_fifo.sv
rtl/imd_credit.sv
rtl/imd_rr_arb.sv
rtl/imd_reset_sync.sv
rtl/imd_sram_1rw.sv
rtl/imd_sram_1r1w.sv
rtl/imd_secded_enc.sv
rtl/imd_secded_dec.sv
rtl/imd_amo_int.sv
rtl/imd_fp_align.sv
rtl/imd_fp_sum.sv
rtl/imd_fp_round.sv
rtl/imd_age_arb.sv
rtl/imd_router_queue.sv
rtl/imd_router_output.sv
rtl/imd_mcast.sv
rtl/imd_router.sv
rtl/imd_req_pkg.sv
rtl/imd_req_ram_fifo.sv
rtl/imd_req_tracker.sv
rtl/imd_req_image.sv
rtl/imd_req_gather.sv
rtl/imd_req_check.sv
rtl/imd_req_coalesce.sv
rtl/imd_req_assembly.sv
rtl/imd_req_reassemble.sv
rtl/imd_req_send.sv
rtl/imd_req_done.sv
rtl/imd_req_agent.sv
rtl/imd_scope_count.sv
rtl/imd_scope.sv
rtl/imd_atomic.sv
rtl/imd_target_arb.sv
rtl/imd_target_bulk.sv
rtl/imd_target_flit.sv
rtl/imd_target_warp_load.sv
rtl/imd_target_warp_bank.sv
rtl/imd_target_warp_picks.sv
rtl/imd_target_warp_head.sv
rtl/imd_target_warp.sv
rtl/imd_slot_ring.sv
rtl/imd_target_lrsp_slots.sv
rtl/imd_target_lrsp_lanes.sv
rtl/imd_target_lrsp.sv
rtl/imd_target_rsp.sv
rtl/imd_txbar.sv
rtl/imd_target_core.sv
rtl/imd_target_banks.sv
rtl/imd_target_ingress.sv
rtl/imd_target_merge.sv
rtl/imd_target.sv
rtl/imd_lmem_mux.sv
rtl/imd_bulk_send.sv
rtl/imd_bulk.sv
rtl/imd_watchdog.sv
rtl/imd_cbar.sv
rtl/imd_exit.sv
rtl/imd_ctrl_errlog.sv
rtl/imd_ctrl.sv
rtl/imd_node.sv
rtl/imd_top.sv
