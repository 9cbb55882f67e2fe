// =============================================================================
// mws_binds.sv
// Checker binds for every unit
// =============================================================================

bind mws_fetch mws_fetch_checker #(
    .NUM_SCHED (NUM_SCHED),
    .PARK_SLOTS(PARK_SLOTS)
) u_fetch_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .ic_req_valid(ic_req_valid),
    .ic_req_ready(ic_req_ready),
    .ic_req_addr (ic_req_addr),
    .ic_req_warp (ic_req_warp),
    .ic_rsp_valid(ic_rsp_valid),
    .ic_rsp_warp (ic_rsp_warp),
    .launch_start(launch.start),
    .launch_warp (launch.warp),
    .issue_valid (issue.valid),
    .issue_warp  (issue.warp),
    .issue_taken (issue.taken),
    .issue_entry (issue.entry),
    .running     (warps.running),
    .active      (pool.active),
    .push_valid  (fetch.push_valid),
    .push_warp   (fetch.push_warp),
    .pending     (pending),
    .buffer_empty(buffer_empty),
    .buffer_pair (buffer_pair),
    .plain_single(plain_single),
    .late_hit    (late_hit),
    .use_late    (use_late),
    .grant_valid (grant_valid),
    .grant_warp  (grant_warp),
    .park_valid  (park_valid),
    .park_warp   (park_warp)
);

bind mws_ibuffer mws_ibuffer_checker #(
    .NUM_SCHED(NUM_SCHED)
) u_ibuffer_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .launch_start(launch.start),
    .launch_warp (launch.warp),
    .push_valid  (fetch.push_valid),
    .push_warp   (fetch.push_warp),
    .empty_next  (fetch.empty_next),
    .issue_valid (issue.valid),
    .issue_warp  (issue.warp),
    .issue_entry (issue.entry),
    .head_valid  (head_valid),
    .head_entry  (head_entry),
    .tail_valid  (tail_valid)
);

bind mws_predicate mws_predicate_checker #(
    .NUM_SCHED(NUM_SCHED)
) u_predicate_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .launch_start  (launch.start),
    .launch_warp   (launch.warp),
    .launch_mask_in(launch.mask),
    .pwr_valid     (wb.pwr_valid),
    .pwr_warp      (wb.pwr_warp),
    .pwr_reg       (wb.pwr_reg),
    .pwr_mask      (wb.pwr_mask),
    .launch_mask   (launch_mask),
    .guard_mask    (pred.guard_mask)
);

bind mws_dispatch mws_dispatch_checker #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_COLL (NUM_COLL)
) u_dispatch_checker (
    .*,
    .disp_ready         (disp.ready),
    .disp_entry         (disp.entry),
    .disp_older         (disp.older),
    .disp_take          (disp.take),
    .credit_alu_free    (credit.alu_free),
    .credit_alu_free_tag(credit.alu_free_tag),
    .credit_alu_alloc   (credit.alu_alloc),
    .credit_sfu_free    (credit.sfu_free),
    .credit_sfu_free_tag(credit.sfu_free_tag),
    .credit_sfu_alloc   (credit.sfu_alloc),
    .tag_busy           (u_load_tags.busy_q),
    .tag_avail          (ldtag.avail),
    .tag_offer          (ldtag.tag),
    .tag_reserve        (u_load_tags.reserve),
    .tag_reserved       (issue.load_tag),
    .tag_release_valid  (ldtag.release_valid),
    .tag_release        (ldtag.release_tag)
);

bind mws_load_tags mws_load_tags_checker #(
    .NUM_SCHED(NUM_SCHED)
) u_load_tags_checker (
    .*
);

bind mws_writeback mws_writeback_checker #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_BANKS(NUM_BANKS)
) u_writeback_checker (
    .*,
    .older              (u_arbiter.older_q),
    .credit_alu_alloc   (credit.alu_alloc),
    .credit_alu_free_tag(credit.alu_free_tag),
    .credit_sfu_alloc   (credit.sfu_alloc),
    .credit_sfu_free_tag(credit.sfu_free_tag),
    .fwd_ok             (wb.fwd_ok),
    .wr_en              (rf.wr_en),
    .wr_data            (rf.wr_data),
    .vclr_valid         (wb.vclr_valid),
    .lderr_valid        (wb.lderr_valid)
);

bind mws_lifecycle mws_lifecycle_checker #(.NUM_SCHED(NUM_SCHED)) u_lifecycle_checker (.*);
bind mws_csr mws_csr_checker #(.NUM_SCHED(NUM_SCHED)) u_csr_checker (.*);
bind mws_fault_queue mws_fault_queue_checker u_fault_queue_checker (.*);

bind mws_opc_core mws_opc_checker #(
    .WARPS (WARPS),
    .BANKS (BANKS),
    .COLLS (COLLS),
    .SCHEDS(SCHEDS),
    .SLOTS (SLOTS),
    .REG_W (REG_W),
    .DATA_W(DATA_W),
    .TAG_W (TAG_W)
) u_opc_checker (
    .*
);

bind mws_rf mws_rf_checker #(
    .NUM_BANKS(NUM_BANKS)
) u_rf_checker (
    .clk(clk),
    .rf (rf)
);

bind mws_scoreboard mws_scoreboard_checker #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_BANKS(NUM_BANKS)
) u_scoreboard_checker (
    .*
);

bind mws_pool_sched mws_pool_checker #(
    .NUM_SCHED(NUM_SCHED),
    .SCHED    (SCHED)
) u_pool_checker (
    .*
);

bind mws_issue_sched mws_issue_checker #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_COLL (NUM_COLL),
    .SCHED    (SCHED)
) u_issue_checker (
    .*
);
