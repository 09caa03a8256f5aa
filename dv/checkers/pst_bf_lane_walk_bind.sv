// Checker binding for pst_bf_lane_walk. The walk has no reset port, so the checker takes the
// lane's reset by an upward reference.
bind pst_bf_lane_walk pst_bf_lane_walk_checker u_pst_bf_lane_walk_checker (
    .clk               (clk),
    .rst_n             (pst_bf_lane.rst_n),
    .lane_walk_load    (lane_walk_load),
    .lane_walk_rx      (lane_walk_rx),
    .lane_walk_residual(lane_walk_residual),
    .lane_walk_advance (lane_walk_advance),
    .lane_walk_t_step  (lane_walk_t_step),
    .walk_lane_rx_s2   (walk_lane_rx_s2)
);
