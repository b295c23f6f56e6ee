// =============================================================================
// cm_mbist_chip_pkg.sv : memory table of the radar transceiver
// =============================================================================

package cm_mbist_chip_pkg;

  import cm_mbist_pkg::*;

  // Radar-cube, FFT and system buffers in bus order; one bus stage after
  // every eighth collar on the return channel.
  localparam cm_mem_table_t CHIP_MEM_TABLE = '{
    mem_entry(12, 2,  64, 3, 3, 1'b1, 'h01e1, 'h3),  // 31 trace_buf 4096x64
    mem_entry(11, 3,  32, 3, 3, 1'b0, 'h006c, 'h2),  // 30 eth_tx 2048x32
    mem_entry(11, 3,  32, 3, 3, 1'b1, 'h00f3, 'h5),  // 29 eth_rx 2048x32
    mem_entry(10, 2, 128, 2, 3, 1'b0, 'h00a6, 'h2),  // 28 cpu_cache_dat 1024x128
    mem_entry( 8, 1,  22, 1, 3, 1'b1, 'h0059, 'h1),  // 27 cpu_cache_tag 256x22
    mem_entry(13, 3,  32, 2, 3, 1'b0, 'h01d2, 'h4),  // 26 cpu_dtcm 8192x32
    mem_entry(13, 3,  32, 2, 3, 1'b1, 'h02e5, 'h7),  // 25 cpu_itcm 8192x32
    mem_entry( 9, 2,  96, 1, 3, 1'b0, 'h002d, 'h3),  // 24 dma_desc 512x96
    mem_entry( 8, 0,   8, 1, 2, 1'b1, 'h00e1, 'h0),  // 23 spi_fifo 256x8
    mem_entry( 8, 1,  40, 1, 2, 1'b0, 'h003c, 'h1),  // 22 cal_table 256x40
    mem_entry(11, 2,  72, 2, 2, 1'b1, 'h00d6, 'h2),  // 21 track_buf 2048x72
    mem_entry(10, 1,  72, 2, 2, 1'b0, 'h01b1, 'h1),  // 20 det_list 1024x72
    mem_entry(10, 2,  24, 1, 2, 1'b1, 'h00e3, 'h3),  // 19 cfar_thresh 1024x24
    mem_entry(12, 3,  48, 1, 2, 1'b0, 'h01c7, 'h4),  // 18 cfar_map 4096x48
    mem_entry( 9, 1, 256, 2, 2, 1'b1, 'h005a, 'h1),  // 17 angle_buf_1 512x256
    mem_entry( 9, 0, 256, 2, 2, 1'b0, 'h01a5, 'h0),  // 16 angle_buf_0 512x256
    mem_entry(10, 1, 256, 3, 1, 1'b1, 'h010f, 'h0),  // 15 doppler_3 1024x256
    mem_entry(10, 1, 256, 3, 1, 1'b0, 'h00f0, 'h1),  // 14 doppler_2 1024x256
    mem_entry(11, 1, 128, 2, 1, 1'b1, 'h02aa, 'h0),  // 13 doppler_1 2048x128
    mem_entry(11, 1, 128, 2, 1, 1'b0, 'h0155, 'h1),  // 12 doppler_0 2048x128
    mem_entry(13, 2,  64, 3, 1, 1'b1, 'h03c3, 'h1),  // 11 cube_3 8192x64
    mem_entry(14, 0,  16, 3, 1, 1'b0, 'h1f0f, 'h0),  // 10 cube_2 16384x16
    mem_entry(14, 3,  32, 3, 1, 1'b1, 'h02b2, 'h6),  //  9 cube_1 16384x32
    mem_entry(14, 3,  32, 3, 1, 1'b0, 'h04d1, 'h3),  //  8 cube_0 16384x32
    mem_entry(12, 3,  64, 3, 0, 1'b1, 'h00c3, 'h5),  //  7 fft_buf_2 4096x64
    mem_entry(12, 2,  64, 2, 0, 1'b0, 'h015a, 'h2),  //  6 fft_buf_1 4096x64
    mem_entry(12, 2,  64, 2, 0, 1'b1, 'h02a5, 'h1),  //  5 fft_buf_0 4096x64
    mem_entry(10, 2,  36, 2, 0, 1'b0, 'h0031, 'h3),  //  4 fft_twiddle 1024x36
    mem_entry(10, 2,  18, 2, 0, 1'b1, 'h0024, 'h2),  //  3 window_coef 1024x18
    mem_entry( 9, 1,  16, 1, 0, 1'b0, 'h0011, 'h1),  //  2 chirp_lut 512x16
    mem_entry( 8, 0,   8, 1, 0, 1'b1, 'h000a, 'h0),  //  1 adc_fifo_1 256x8
    mem_entry( 8, 0,   8, 1, 0, 1'b0, 'h0005, 'h0)  //  0 adc_fifo_0 256x8
  };

endpackage
