`ifndef FB_GATE_LEVEL
bind fb_xbar fb_xbar_mon u_fb_xbar_mon (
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

bind fb_xbar fb_port_mon u_fb_port_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (flush_i),
    .sel_i      (sel_i),
    .dst_valid_o(dst_valid_o),
    .dst_ready_i(dst_ready_i)
);
`endif
