// Fine timing checker binding

bind mgo_finetime mgo_finetime_chk u_chk (
    .mac_run    (u_corr.mac_run_q),
    .mac_slot   (u_corr.slot_q),
    .mac_restart(u_corr.reduced_valid_q1),
    .*
);
