// =============================================================================
// ccd_common_bind.sv
// Binds of the shared wrapper checkers
// =============================================================================

bind ccd_ram_sp ccd_ram_sp_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ccd_ram_sp_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .client_ram_enable_s0    (client_ram_enable_s0),
    .client_ram_write_s0     (client_ram_write_s0),
    .client_ram_address_s0   (client_ram_address_s0),
    .client_ram_write_data_s0(client_ram_write_data_s0),
    .ram_client_read_data_s1 (ram_client_read_data_s1)
);

bind ccd_ram_1r1w ccd_ram_1r1w_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ccd_ram_1r1w_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .writer_ram_enable_s0 (writer_ram_enable_s0),
    .writer_ram_address_s0(writer_ram_address_s0),
    .writer_ram_data_s0   (writer_ram_data_s0),
    .reader_ram_enable_s0 (reader_ram_enable_s0),
    .reader_ram_address_s0(reader_ram_address_s0),
    .ram_reader_data_s1   (ram_reader_data_s1)
);

bind ccd_reset_sync ccd_reset_sync_sva u_ccd_reset_sync_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .sync_rst_n(sync_rst_n)
);

bind ccd_fifo ccd_fifo_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ccd_fifo_sva (
    .clk                  (clk),
    .rst_n                (rst_n),
    .upstream_fifo_valid  (upstream_fifo_valid),
    .upstream_fifo_data   (upstream_fifo_data),
    .fifo_upstream_ready  (fifo_upstream_ready),
    .fifo_downstream_valid(fifo_downstream_valid),
    .fifo_downstream_data (fifo_downstream_data),
    .downstream_fifo_ready(downstream_fifo_ready),
    .fifo_count           (fifo_count)
);

bind ccd_axis_slice ccd_axis_slice_sva #(
    .WIDTH(WIDTH)
) u_ccd_axis_slice_sva (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .upstream_slice_tvalid  (upstream_slice_tvalid),
    .upstream_slice_tdata   (upstream_slice_tdata),
    .slice_upstream_tready  (slice_upstream_tready),
    .slice_downstream_tvalid(slice_downstream_tvalid),
    .slice_downstream_tdata (slice_downstream_tdata),
    .downstream_slice_tready(downstream_slice_tready)
);
