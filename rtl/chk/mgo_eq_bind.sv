// Equalizer checker binding

bind mgo_eq mgo_eq_chk u_chk (.*);
