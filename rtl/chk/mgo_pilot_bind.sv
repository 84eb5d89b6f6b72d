// Pilot tracking checker binding
bind mgo_pilot mgo_pilot_chk u_chk (.*);
