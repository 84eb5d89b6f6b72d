// Detector checker binding
bind mgo_detect mgo_detect_chk u_detect_chk (.*);
bind mgo_detect_dc mgo_detect_dc_chk #(.BlockLog2(BlockLog2)) u_detect_dc_chk (.*);
