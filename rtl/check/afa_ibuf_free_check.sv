// Ingress free list checker binding

bind afa_ibuf_free afa_free_list_check #(
    .ENTRIES(ROWS)
) u_free_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .pop       (pop),
    .avail     (avail),
    .head_index(head_row),
    .push      (push),
    .push_index(push_row),
    .count     (count)
);
