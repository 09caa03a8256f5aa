rtl/pst_bf_pkg.sv
rtl/pst_reset_sync.sv
rtl/pst_ram_sp.sv
rtl/pst_fifo.sv
rtl/pst_bf_slice.sv
rtl/pst_bf_stop.sv
rtl/pst_bf_csr_queue.sv
rtl/pst_bf_csr.sv
rtl/pst_bf_seq_token.sv
rtl/pst_bf_seq_window.sv
rtl/pst_bf_seq_load.sv
rtl/pst_bf_seq.sv
rtl/pst_bf_rdma.sv
rtl/pst_bf_chbuf.sv
rtl/pst_bf_seed_square.sv
rtl/pst_bf_seed_root.sv
rtl/pst_bf_seed_recip.sv
rtl/pst_bf_seed_offset.sv
rtl/pst_bf_seed.sv
rtl/pst_bf_dist.sv
rtl/pst_bf_lane_walk.sv
rtl/pst_bf_lane_product.sv
rtl/pst_bf_lane_prep.sv
rtl/pst_bf_lane_words.sv
rtl/pst_bf_lane_weight.sv
rtl/pst_bf_lane_token.sv
rtl/pst_bf_lane.sv
rtl/pst_bf_sum_group.sv
rtl/pst_bf_sum_tree.sv
rtl/pst_bf_sum_acc.sv
rtl/pst_bf_sum.sv
rtl/pst_bf_wdma.sv
rtl/pst_bf_top.sv
