// FIFO checker binding

bind mgo_fifo mgo_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_chk (.*);
