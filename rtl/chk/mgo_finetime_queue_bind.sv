// Fine timing shift queue checker binding

bind mgo_finetime_queue mgo_finetime_queue_chk #(
    .Width(Width),
    .Depth(Depth)
) u_queue_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop      (pop),
    .flush    (flush),
    .push_data(push_data),
    .count    (count),
    .head     (head)
);
