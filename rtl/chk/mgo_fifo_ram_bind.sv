// RAM FIFO checker binding
bind mgo_fifo_ram mgo_fifo_ram_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_ram_chk (.*);
