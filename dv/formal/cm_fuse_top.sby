# =============================================================================
# cm_fuse_top.sby : fuse controller program range and load time proofs
# =============================================================================

# The controller runs with a 64-bit array, a read strobe of 1 cycle and
# pulse, setup and hold of 2. The macro's read data and supply are free,
# except that the load proof reads any fixed fuse contents.
#
# The range proof and its reach cut the encoder, decoder, image and
# distributor loose: their outputs are free in every cycle, which covers any
# session content and any image. The sequencer's own pulse rules are proved
# for any inputs in cm_fuse_mac.sby and are left out here.
#
# The load proof is bounded. It runs from reset with an always-ready
# receiver, no capture, no distribution request and no register write but
# LOAD, and checks every load that starts early enough to end within the
# depth. The bound B comes from the steps of a load. A word read through the
# sequencer takes W = T_READ + 3 cycles. A header takes H = 3 W + 10, three
# word reads and up to seven alignment shifts. The array holds at most
# S = ARRAY_BITS / 16 sessions, and one more header read ends the data. The
# CRC and record passes decode each bit at most twice at one bit a cycle,
# and each pass of a session reads two words before its first bit. At most
# ARRAY_BITS / 9 records become pending, and each takes at most 4 cycles to
# send. With 8 cycles for the load's start and end,
# B = (S + 1) H + 2 ARRAY_BITS + 4 W S + 4 (ARRAY_BITS / 9) + 8,
# which is 338 at this size.

[tasks]
range
range_nowrap
load
reach

[options]
range: mode prove
range_nowrap: mode prove
load: mode bmc
load: depth 352
reach: mode cover
reach: depth 70
timeout 720

[engines]
range: abc pdr
range_nowrap: abc pdr
load: abc bmc3
reach: smtbmc yices

[script]
range: read_slang -D FORMAL -D CM_FUSE_LOAD_BOUND=338 --no-implicit-memories --top cm_fuse_top_formal -G LOAD_ONLY=0 cm_repair_pkg.sv cm_fuse_pkg.sv cm_fuse_chip_pkg.sv cm_rst_sync.sv cm_sync.sv cm_clk_gate.sv cm_gated_reg.sv cm_rf_1r1w_twin.sv cm_fuse_regs.sv cm_fuse_mac.sv cm_fuse_enc.sv cm_fuse_dec.sv cm_fuse_image.sv cm_fuse_dist.sv cm_fuse_ctrl_word.sv cm_fuse_ctrl_seq.sv cm_fuse_ctrl.sv cm_fuse_top.sv cm_fuse_mac_props.sv cm_fuse_mac_bind.sv cm_fuse_top_props.sv cm_fuse_top_formal_bind.sv cm_fuse_top_formal.sv
range_nowrap: read_slang -D FORMAL -D CM_FUSE_LOAD_BOUND=338 --no-implicit-memories --top cm_fuse_top_formal -G LOAD_ONLY=0 -G NO_WRAP=1 cm_repair_pkg.sv cm_fuse_pkg.sv cm_fuse_chip_pkg.sv cm_rst_sync.sv cm_sync.sv cm_clk_gate.sv cm_gated_reg.sv cm_rf_1r1w_twin.sv cm_fuse_regs.sv cm_fuse_mac.sv cm_fuse_enc.sv cm_fuse_dec.sv cm_fuse_image.sv cm_fuse_dist.sv cm_fuse_ctrl_word.sv cm_fuse_ctrl_seq.sv cm_fuse_ctrl.sv cm_fuse_top.sv cm_fuse_mac_props.sv cm_fuse_mac_bind.sv cm_fuse_top_props.sv cm_fuse_top_formal_bind.sv cm_fuse_top_formal.sv
load: read_slang -D FORMAL -D CM_FUSE_LOAD_BOUND=338 --no-implicit-memories --top cm_fuse_top_formal -G LOAD_ONLY=1 cm_repair_pkg.sv cm_fuse_pkg.sv cm_fuse_chip_pkg.sv cm_rst_sync.sv cm_sync.sv cm_clk_gate.sv cm_gated_reg.sv cm_rf_1r1w_twin.sv cm_fuse_regs.sv cm_fuse_mac.sv cm_fuse_enc.sv cm_fuse_dec.sv cm_fuse_image.sv cm_fuse_dist.sv cm_fuse_ctrl_word.sv cm_fuse_ctrl_seq.sv cm_fuse_ctrl.sv cm_fuse_top.sv cm_fuse_mac_props.sv cm_fuse_mac_bind.sv cm_fuse_top_props.sv cm_fuse_top_formal_bind.sv cm_fuse_top_formal.sv
reach: read_slang -D FORMAL -D CM_FUSE_LOAD_BOUND=338 --no-implicit-memories --top cm_fuse_top_formal -G LOAD_ONLY=0 cm_repair_pkg.sv cm_fuse_pkg.sv cm_fuse_chip_pkg.sv cm_rst_sync.sv cm_sync.sv cm_clk_gate.sv cm_gated_reg.sv cm_rf_1r1w_twin.sv cm_fuse_regs.sv cm_fuse_mac.sv cm_fuse_enc.sv cm_fuse_dec.sv cm_fuse_image.sv cm_fuse_dist.sv cm_fuse_ctrl_word.sv cm_fuse_ctrl_seq.sv cm_fuse_ctrl.sv cm_fuse_top.sv cm_fuse_mac_props.sv cm_fuse_mac_bind.sv cm_fuse_top_props.sv cm_fuse_top_formal_bind.sv cm_fuse_top_formal.sv
prep -top cm_fuse_top_formal
simplemap t:$logic_and a:src=*cm_clk_gate.sv* %i
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch %u
select -assert-none t:$*dff* t:$*dff* w:clk_i %co1:+[CLK] %i %d
range: chformal -assert -remove c:*.a_top_load_time c:*.a_mac_*
range_nowrap: chformal -assert -remove c:*.a_top_load_time c:*.a_mac_*
range: cutpoint w:u_top.enc_len_done w:u_top.enc_len w:u_top.enc_records w:u_top.enc_session w:u_top.enc_img_req w:u_top.enc_img_mem w:u_top.enc_bit_valid w:u_top.enc_bit w:u_top.enc_bit_last
range_nowrap: cutpoint w:u_top.enc_len_done w:u_top.enc_len w:u_top.enc_records w:u_top.enc_session w:u_top.enc_img_req w:u_top.enc_img_mem w:u_top.enc_bit_valid w:u_top.enc_bit w:u_top.enc_bit_last
reach: cutpoint w:u_top.enc_len_done w:u_top.enc_len w:u_top.enc_records w:u_top.enc_session w:u_top.enc_img_req w:u_top.enc_img_mem w:u_top.enc_bit_valid w:u_top.enc_bit w:u_top.enc_bit_last
range: cutpoint w:u_top.dec_done w:u_top.dec_crc_ok w:u_top.dec_format_err w:u_top.dec_rd_valid w:u_top.dec_rd_word w:u_top.dec_rec_valid w:u_top.dec_rec_mem w:u_top.dec_rec_value
range_nowrap: cutpoint w:u_top.dec_done w:u_top.dec_crc_ok w:u_top.dec_format_err w:u_top.dec_rd_valid w:u_top.dec_rd_word w:u_top.dec_rec_valid w:u_top.dec_rec_mem w:u_top.dec_rec_value
reach: cutpoint w:u_top.dec_done w:u_top.dec_crc_ok w:u_top.dec_format_err w:u_top.dec_rd_valid w:u_top.dec_rd_word w:u_top.dec_rec_valid w:u_top.dec_rec_mem w:u_top.dec_rec_value
range: cutpoint w:u_top.cap_ready w:u_top.cap_busy w:u_top.ev_unrepairable w:u_top.ev_absent w:u_top.img_rd_gnt w:u_top.img_entry w:u_top.valid w:u_top.dirty w:u_top.pending
range_nowrap: cutpoint w:u_top.cap_ready w:u_top.cap_busy w:u_top.ev_unrepairable w:u_top.ev_absent w:u_top.img_rd_gnt w:u_top.img_entry w:u_top.valid w:u_top.dirty w:u_top.pending
reach: cutpoint w:u_top.cap_ready w:u_top.cap_busy w:u_top.ev_unrepairable w:u_top.ev_absent w:u_top.img_rd_gnt w:u_top.img_entry w:u_top.valid w:u_top.dirty w:u_top.pending
range: cutpoint w:u_top.dist_rd_req w:u_top.dist_rd_mem w:u_top.dist_held w:u_top.rep_valid w:u_top.rep_mem_o w:u_top.rep_repair_o
range_nowrap: cutpoint w:u_top.dist_rd_req w:u_top.dist_rd_mem w:u_top.dist_held w:u_top.rep_valid w:u_top.rep_mem_o w:u_top.rep_repair_o
reach: cutpoint w:u_top.dist_rd_req w:u_top.dist_rd_mem w:u_top.dist_held w:u_top.rep_valid w:u_top.rep_mem_o w:u_top.rep_repair_o
load: chformal -assert -remove c:*.a_top_pulse_* c:*.a_top_quiet_in_reset c:*.a_mac_*
reach: chformal -assert -remove
opt_clean

[files]
../../rtl/cm_assert.svh
../../rtl/cm_repair_pkg.sv
../../rtl/cm_fuse_pkg.sv
../../rtl/cm_fuse_chip_pkg.sv
../../rtl/cm_rst_sync.sv
../../rtl/cm_sync.sv
../../rtl/cm_clk_gate.sv
../../rtl/cm_gated_reg.sv
cm_rf_1r1w_twin.sv
../../rtl/cm_fuse_regs.sv
../../rtl/cm_fuse_mac.sv
../../rtl/cm_fuse_enc.sv
../../rtl/cm_fuse_dec.sv
../../rtl/cm_fuse_image.sv
../../rtl/cm_fuse_dist.sv
../../rtl/cm_fuse_ctrl_word.sv
../../rtl/cm_fuse_ctrl_seq.sv
../../rtl/cm_fuse_ctrl.sv
../../rtl/cm_fuse_top.sv
cm_fuse_mac_props.sv
cm_fuse_mac_bind.sv
cm_fuse_top_props.sv
cm_fuse_top_formal_bind.sv
cm_fuse_top_formal.sv
