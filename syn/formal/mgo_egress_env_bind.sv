// Egress neighbour rules and state invariants binding

// The macros split every entry, so a macro build checks the entries in the FIFO checker's own copy,
// which that checker compares with the head on every cycle.
bind mgo_egress mgo_egress_env_chk u_env_chk (
`ifdef MGO_IHP_MACROS
    .fifo_mem   (u_tones.u_fifo_chk.model_q),
`else
    .fifo_mem   (u_tones.u_ram.mem_q),
`endif
    .fifo_wr_ptr(u_tones.wr_ptr_q),
    .fifo_rd_ptr(u_tones.rd_ptr_q),
    .*
);
