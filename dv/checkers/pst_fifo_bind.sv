// Checker binding for pst_fifo
bind pst_fifo pst_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_pst_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_clear(fifo_clear),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .fifo_count(fifo_count)
);
