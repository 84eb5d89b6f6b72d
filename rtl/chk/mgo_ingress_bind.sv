// Ingress checker binding
bind mgo_ingress mgo_ingress_chk u_ingress_chk (.*);
