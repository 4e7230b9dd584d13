// Table loader unit test binds

// The bench drives the loader's reset as the port's, so one reset serves both
bind bol_table_loader bol_table_loader_chk #(
    .AXI_ID_W(AXI_ID_W)
) u_table_loader_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wdata(s_axi_wdata),
    .s_axi_wstrb(s_axi_wstrb),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .clear_start(clear_start),
    .clear_busy(clear_busy),
    .load_mode(load_mode),
    .commit_done(commit_done),
    .tbl_wr_valid(tbl_wr_valid),
    .ext_wr_valid(ext_wr_valid),
    .chk_start(chk_start)
);
