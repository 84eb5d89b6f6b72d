// Sequencer close and abort checker binding

bind mgo_seq mgo_seq_flow_chk u_flow_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .state_q            (state_q),
    .front_active       (front_active),
    .front_cause_valid  (front_cause_valid),
    .host_abort         (host_abort),
    .new_front          (new_front),
    .alive_q            (alive_q),
    .pending_q          (pending_q),
    .slot_we            (slot_we),
    .limit_q            (limit_q),
    .final_q            (final_q),
    .meas_q             (meas_q),
    .window_q           (window_q),
    .limit_valid_q      (limit_valid_q),
    .window_limit_q     (window_limit_q),
    .seq_egr_reserve    (seq_egr_reserve),
    .seq_egr_reserve_pkt(seq_egr_reserve_pkt),
    .seq_egr_close_valid(seq_egr_close_valid),
    .seq_egr_close      (seq_egr_close),
    .seq_fft_abort      (seq_fft_abort),
    .seq_fft_abort_pkt  (seq_fft_abort_pkt),
    .seq_eq_abort       (seq_eq_abort),
    .seq_eq_abort_pkt   (seq_eq_abort_pkt)
);
