`ifndef FB_GATE_LEVEL
bind fb_xbar fb_xbar_cov u_fb_xbar_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .sel_i      (sel_i),
    .src_valid_i(src_valid_i),
    .src_token_i(src_token_i),
    .src_ready_o(src_ready_o),
    .dst_valid_o(dst_valid_o),
    .dst_token_o(dst_token_o),
    .dst_ready_i(dst_ready_i)
);
`endif

bind fb_axi_mem fb_axi_cov u_fb_axi_cov (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .awaddr_i (awaddr_i),
    .awlen_i  (awlen_i),
    .awvalid_i(awvalid_i),
    .awready_i(awready_o),
    .wdata_i  (wdata_i),
    .wvalid_i (wvalid_i),
    .wready_i (wready_o),
    .bresp_i  (bresp_o),
    .bvalid_i (bvalid_o),
    .bready_i (bready_i),
    .arid_i   (arid_i),
    .arqos_i  (arqos_i),
    .arvalid_i(arvalid_i),
    .arready_i(arready_o),
    .rid_i    (rid_o),
    .rresp_i  (rresp_o),
    .rlast_i  (rlast_o),
    .rvalid_i (rvalid_o),
    .rready_i (rready_i)
);

`ifndef FB_GATE_LEVEL
bind fb_xbar fb_ring_xbar_cov u_fb_ring_xbar_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .sel_i      (sel_i),
    .src_valid_i(src_valid_i),
    .src_ready_o(src_ready_o),
    .dst_valid_o(dst_valid_o),
    .dst_ready_i(dst_ready_i)
);

bind fb_xbar fb_gather_xbar_cov u_fb_gather_xbar_cov (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .sel_i      (sel_i),
    .dst_valid_o(dst_valid_o),
    .dst_token_o(dst_token_o),
    .dst_ready_i(dst_ready_i)
);

bind fb_fifo fb_fifo_cov #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fb_fifo_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush_i   (flush_i),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .count_o   (count_o)
);

bind fb_rr_arb fb_tile_arb_cov #(
    .N(N)
) u_fb_tile_arb_cov (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req_i (req_i),
    .gnt_o (gnt_o),
    .take_i(take_i)
);

bind fb_dma_tags fb_dma_tags_cov u_fb_dma_tags_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .alloc_i   (alloc_i),
    .rx_valid_i(rx_valid_i),
    .rx_tag_i  (rx_tag_i),
    .rx_last_i (rx_last_i)
);

bind fb_dma_rob fb_dma_rob_cov u_fb_dma_rob_cov (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .r_valid_i(r_valid_i),
    .r_ready_o(r_ready_o)
);

bind fb_dma_wr_stage fb_dma_stage_cov u_fb_dma_stage_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .burst_i      (burst_i),
    .burst_ready_o(burst_ready_o)
);

bind fb_cmd_regs fb_regs_cov u_fb_regs_cov (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .ring_head_i     (ring_head_i),
    .int_set_i       (int_set_i)
);
`endif
