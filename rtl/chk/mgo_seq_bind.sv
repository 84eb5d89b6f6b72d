// Sequencer checker binding
bind mgo_seq mgo_seq_chk u_seq_chk (
    .*,
    .cand_q(cand_q)
);
