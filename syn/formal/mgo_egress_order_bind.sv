// Egress scoreboard binding, one per packet number

bind mgo_egress mgo_egress_order_chk u_order_chk_0 (
    .watch(pkt_id_t'(0)),
    .*
);
bind mgo_egress mgo_egress_order_chk u_order_chk_1 (
    .watch(pkt_id_t'(1)),
    .*
);
bind mgo_egress mgo_egress_order_chk u_order_chk_2 (
    .watch(pkt_id_t'(2)),
    .*
);
bind mgo_egress mgo_egress_order_chk u_order_chk_3 (
    .watch(pkt_id_t'(3)),
    .*
);
