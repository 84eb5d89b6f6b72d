// Configuration checker binding
bind mgo_cfg mgo_cfg_chk u_cfg_chk (.*);
