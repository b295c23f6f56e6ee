// =============================================================================
// cm_fuse_chip_pkg.sv : fuse table of the radar transceiver
// =============================================================================

package cm_fuse_chip_pkg;

  import cm_fuse_pkg::*;

  // Physical row bits and IO position bits of each memory, in memory ID order
  // of the MBIST's chip table
  localparam cm_fuse_table_t CHIP_FUSE_TABLE = '{
    fuse_entry(10, 6),  // 31 trace_buf 4096x64
    fuse_entry( 8, 5),  // 30 eth_tx 2048x32
    fuse_entry( 8, 5),  // 29 eth_rx 2048x32
    fuse_entry( 8, 7),  // 28 cpu_cache_dat 1024x128
    fuse_entry( 7, 5),  // 27 cpu_cache_tag 256x22
    fuse_entry(10, 5),  // 26 cpu_dtcm 8192x32
    fuse_entry(10, 5),  // 25 cpu_itcm 8192x32
    fuse_entry( 7, 7),  // 24 dma_desc 512x96
    fuse_entry( 8, 3),  // 23 spi_fifo 256x8
    fuse_entry( 7, 6),  // 22 cal_table 256x40
    fuse_entry( 9, 7),  // 21 track_buf 2048x72
    fuse_entry( 9, 7),  // 20 det_list 1024x72
    fuse_entry( 8, 5),  // 19 cfar_thresh 1024x24
    fuse_entry( 9, 6),  // 18 cfar_map 4096x48
    fuse_entry( 8, 8),  // 17 angle_buf_1 512x256
    fuse_entry( 9, 8),  // 16 angle_buf_0 512x256
    fuse_entry( 9, 8),  // 15 doppler_3 1024x256
    fuse_entry( 9, 8),  // 14 doppler_2 1024x256
    fuse_entry(10, 7),  // 13 doppler_1 2048x128
    fuse_entry(10, 7),  // 12 doppler_0 2048x128
    fuse_entry(11, 6),  // 11 cube_3 8192x64
    fuse_entry(14, 4),  // 10 cube_2 16384x16
    fuse_entry(11, 5),  //  9 cube_1 16384x32
    fuse_entry(11, 5),  //  8 cube_0 16384x32
    fuse_entry( 9, 6),  //  7 fft_buf_2 4096x64
    fuse_entry(10, 6),  //  6 fft_buf_1 4096x64
    fuse_entry(10, 6),  //  5 fft_buf_0 4096x64
    fuse_entry( 8, 6),  //  4 fft_twiddle 1024x36
    fuse_entry( 8, 5),  //  3 window_coef 1024x18
    fuse_entry( 8, 4),  //  2 chirp_lut 512x16
    fuse_entry( 8, 3),  //  1 adc_fifo_1 256x8
    fuse_entry( 8, 3)   //  0 adc_fifo_0 256x8
  };

endpackage
