// Egress checker binding

bind mgo_egress mgo_egress_chk u_chk (.*);
