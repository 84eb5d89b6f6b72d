// Egress scoreboard binding, one per packet number

bind mgo_egress mgo_egress_order_chk u_order_chk_0 (
    .watch (pkt_id_t'(0)),
    .held_q(u_env_chk.held_q),
    .*
);
bind mgo_egress mgo_egress_order_chk u_order_chk_1 (
    .watch (pkt_id_t'(1)),
    .held_q(u_env_chk.held_q),
    .*
);
bind mgo_egress mgo_egress_order_chk u_order_chk_2 (
    .watch (pkt_id_t'(2)),
    .held_q(u_env_chk.held_q),
    .*
);
bind mgo_egress mgo_egress_order_chk u_order_chk_3 (
    .watch (pkt_id_t'(3)),
    .held_q(u_env_chk.held_q),
    .*
);
