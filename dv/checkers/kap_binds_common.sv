// Checker binds for the shared FIFOs and RAMs

bind kap_fifo kap_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_kap_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .push(push),
    .push_data(push_data),
    .full(full),
    .pop(pop),
    .pop_data(pop_data),
    .empty(empty),
    .level(level)
);

bind kap_async_fifo kap_async_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_kap_async_fifo_chk (
    .wr_clk(wr_clk),
    .wr_en(wr_en),
    .wr_data(wr_data),
    .wr_full(wr_full),
    .rd_clk(rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_en(rd_en),
    .rd_data(rd_data),
    .rd_empty(rd_empty),
    .wr_side_rst_n(wr_side_rst_n),
    .wr_up(wr_up),
    .wr_bin(wr_bin),
    .wr_gray(wr_gray),
    .rd_gray_sync(rd_gray_sync),
    .rd_bin(rd_bin),
    .rd_gray(rd_gray),
    .wr_gray_sync(wr_gray_sync),
    .wr_up_sync(wr_up_sync)
);

bind kap_ram_rows kap_ram_rows_chk #(
    .WIDTH (WIDTH),
    .WORDS (WORDS),
    .ROWS  (ROWS),
    .ROW_W (ROW_W),
    .WORD_W(WORD_W)
) u_kap_ram_rows_chk (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_row  (wr_row),
    .wr_word (wr_word),
    .rd_en   (rd_en),
    .rd_fetch(rd_fetch),
    .rd_row  (rd_row),
    .rd_word (rd_word)
);
