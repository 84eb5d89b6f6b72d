// Channel estimator checker binding
bind mgo_chanest mgo_chanest_chk u_chk (.*);
