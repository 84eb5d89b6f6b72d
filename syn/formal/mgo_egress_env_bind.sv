// Egress neighbour rules and state invariants binding

bind mgo_egress mgo_egress_env_chk u_env_chk (
    .fifo_mem   (u_tones.mem_q),
    .fifo_wr_ptr(u_tones.wr_ptr_q),
    .fifo_rd_ptr(u_tones.rd_ptr_q),
    .*
);
