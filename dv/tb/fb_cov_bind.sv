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
