// Common checker binds

bind szp_ram_1rw szp_ram_1rw_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .READ_AHEAD(READ_AHEAD)
) u_ram_1rw_checker (
    .clk  (clk),
    .rst  (rst),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);

bind szp_ram_1r1w szp_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .READ_AHEAD(READ_AHEAD)
) u_ram_1r1w_checker (
    .clk    (clk),
    .rst    (rst),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);

bind szp_ram_2r1w szp_ram_2r1w_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .READ_AHEAD(READ_AHEAD)
) u_ram_2r1w_checker (
    .clk      (clk),
    .rst      (rst),
    .rd_en_a  (rd_en_a),
    .rd_addr_a(rd_addr_a),
    .rd_data_a(rd_data_a),
    .rd_en_b  (rd_en_b),
    .rd_addr_b(rd_addr_b),
    .rd_data_b(rd_data_b),
    .wr_en    (wr_en),
    .wr_addr  (wr_addr),
    .wr_data  (wr_data)
);

bind szp_fifo szp_fifo_checker #(
    .DEPTH  (DEPTH),
    .USE_RAM(USE_RAM)
) u_fifo_checker (
    .clk  (clk),
    .rst  (rst),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
