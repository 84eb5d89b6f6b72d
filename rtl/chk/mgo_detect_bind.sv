// Detector checker binding
bind mgo_detect mgo_detect_chk u_detect_chk (.*);
