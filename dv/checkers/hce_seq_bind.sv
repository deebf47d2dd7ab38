// ============================================================================
// hce_seq_bind.sv  Binds the sequencer checker into hce_seq
// ============================================================================

bind hce_seq hce_seq_checker u_hce_seq_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_count     (regs_count),
    .host_req       (host_req),
    .host_ack       (host_ack),
    .seq_pend_fields(seq_pend_fields),
    .seq_pend_mask  (seq_pend_mask),
    .seq_pend_valid (seq_pend_valid),
    .seq_apply      (seq_apply),
    .seq_apply_lane (seq_apply_lane),
    .seq_ev_commit  (seq_ev_commit),
    .pend_time      (pend_time_q),
    .commit_accept  (commit_accept),
    .cancel_drop    (cancel_drop)
);
