// Checker binding for pst_bf_lane_walk
bind pst_bf_lane_walk pst_bf_lane_walk_checker u_pst_bf_lane_walk_checker (
    .clk               (clk),
    .lane_walk_load    (lane_walk_load),
    .lane_walk_rx      (lane_walk_rx),
    .lane_walk_residual(lane_walk_residual),
    .lane_walk_advance (lane_walk_advance),
    .lane_walk_t_step  (lane_walk_t_step),
    .walk_lane_rx_s2   (walk_lane_rx_s2)
);
