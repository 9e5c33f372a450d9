+incdir+rtl/include
rtl/etm_ram.v
rtl/etm_ecc_enc.v
rtl/etm_ecc_dec.v
rtl/etm_ecc_err.v
rtl/etm_ecc_scrub.v
rtl/etm_ecc_ram.v
rtl/etm_ecc_table.v
rtl/etm_sync.v
rtl/etm_rst_sync.v
rtl/etm_fifo.v
rtl/etm_deq_budget.v
rtl/etm_deq.v
rtl/etm_adm.v
rtl/etm_dsc_refill.v
rtl/etm_dsc.v
rtl/etm_qtb.v
rtl/etm_cfg_recip.v
rtl/etm_cfg_axil.v
rtl/etm_cfg_regs.v
rtl/etm_cfg_shadow.v
rtl/etm_cfg_shadow_commit.v
rtl/etm_cfg_tbl.v
rtl/etm_cfg_closed.v
rtl/etm_cfg.v
rtl/etm_tok_refill.v
rtl/etm_tok_wait.v
rtl/etm_tok_issue.v
rtl/etm_tok_wake.v
rtl/etm_tok_lane_track.v
rtl/etm_tok_lane_gain.v
rtl/etm_tok_lane.v
rtl/etm_tok.v
rtl/etm_whl_fifo.v
rtl/etm_whl_queue.v
rtl/etm_whl_tables.v
rtl/etm_whl_chain.v
rtl/etm_whl_lane_issue.v
rtl/etm_whl_lane_write.v
rtl/etm_whl_lane.v
rtl/etm_whl.v
rtl/etm_sch_ram.v
rtl/etm_sch_ram_buf.v
rtl/etm_sch_memb.v
rtl/etm_sch_port_find.v
rtl/etm_sch_port_select.v
rtl/etm_sch_port_pointer.v
rtl/etm_sch_port_ram.v
rtl/etm_sch_port_owed.v
rtl/etm_sch_port.v
rtl/etm_sch_list_bank.v
rtl/etm_sch_list.v
rtl/etm_sch_cache_arrive.v
rtl/etm_sch_cache_pick.v
rtl/etm_sch_cache_op.v
rtl/etm_sch_cache.v
rtl/etm_sch_pick.v
rtl/etm_sch_queue.v
rtl/etm_sch_sub_ram.v
rtl/etm_sch_sub.v
rtl/etm_sch_clamp.v
rtl/etm_sch_flight.v
rtl/etm_sch_act_filter.v
rtl/etm_sch_act_copy.v
rtl/etm_sch_act.v
rtl/etm_sch_slot.v
rtl/etm_sch.v
rtl/etm_sts_bank.v
rtl/etm_sts.v
rtl/etm_top.v
