// Checker binds for the library modules.
bind vtr_fifo vtr_fifo_chk #(
    .WIDTH      (WIDTH),
    .DEPTH      (DEPTH),
    .ALMOST_FULL(ALMOST_FULL),
    .BYPASS     (BYPASS),
    .COUNT_WIDTH(COUNT_WIDTH)
) u_vtr_fifo_chk (
    .clk        (clk),
    .rst        (rst),
    .s_valid    (s_valid),
    .s_ready    (s_ready),
    .s_data     (s_data),
    .m_valid    (m_valid),
    .m_ready    (m_ready),
    .m_data     (m_data),
    .count      (count),
    .almost_full(almost_full)
);

bind vtr_skid vtr_skid_chk #(
    .WIDTH(WIDTH)
) u_vtr_skid_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

bind vtr_rr_arb vtr_rr_arb_chk #(
    .N          (N),
    .INDEX_WIDTH(INDEX_WIDTH)
) u_vtr_rr_arb_chk (
    .clk        (clk),
    .rst        (rst),
    .request    (request),
    .accept     (accept),
    .lock       (lock),
    .grant      (grant),
    .grant_index(grant_index),
    .grant_valid(grant_valid)
);

bind vtr_ram_1p vtr_ram_1p_chk #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .MACRO      (MACRO),
    .NAMED_MACRO(NAMED_MACRO),
    .ADDR_WIDTH (ADDR_WIDTH)
) u_vtr_ram_1p_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);

bind vtr_ram_1r1w vtr_ram_1r1w_chk #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .ADDR_WIDTH(ADDR_WIDTH)
) u_vtr_ram_1r1w_chk (
    .clk  (clk),
    .rst  (rst),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata)
);

bind vtr_crc32_512 vtr_crc32_512_chk u_vtr_crc32_512_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_first(s_first),
    .s_last (s_last),
    .s_start(s_start),
    .s_end  (s_end),
    .m_valid(m_valid)
);
