// Derotator checker binding

bind mgo_derot mgo_derot_chk u_chk (.*);
