// Egress free list checker binding

bind afa_ebuf_free afa_free_list_check #(
    .ENTRIES(DEPTH),
    .INDEX_W(INDEX_W),
    .COUNT_W(COUNT_W)
) u_free_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .pop       (pop),
    .avail     (head_valid),
    .head_index(head_index),
    .push      (push),
    .push_index(push_index),
    .count     (count)
);
