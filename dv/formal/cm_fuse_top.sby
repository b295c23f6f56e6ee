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
# The load proof covers the power-up load and is bounded. The formal top
# ties the pin reset, the receiver's ready, capture, the distribution request
# and the register port instead of assuming them: one reset, an always-ready
# receiver, no capture, no request and no register access. The unrolled model
# then holds the count since the internal reset's release as a constant of
# each step, and the solver decides only the design. The fuses hold any fixed
# contents. The CRC result, the record values and the image's read data are
# cut loose, since any session may then pass or fail its check and no value
# steers the load's timing. a_load_bound checks that load_done_o has risen
# when the count reaches B, which happens at step B + 6, so a depth of B + 7
# decides the bound. The checker's a_top_load_time, which restarts at every
# LOAD, states the same for this load and is left to simulation here.
#
# B comes from the load steps of the Cornelian repair-fuse specification,
# sections 5.1 to 5.3, with a word read of W = T_READ + 1 = 2 cycles. A header
# spans at most three words and takes 3 W. A pass over a data session of L
# bits takes L + W, and a session that passes its CRC pass is read again by
# the record pass, so a data session costs at most 5 W + 2 L. Each header and
# each pass get 2 cycles for their decisions, and the load's start and end 4.
# A data session holds at least 32 bits and a void session 16, and the data
# ends without a read when fewer than 16 bits are left. At 64 fuses the
# slowest layout is two data sessions of 32 bits, which hold no record,
# B = 2 (5 W + 64) + 2 x 2 + 4 x 2 + 4 = 164.
# One data session of 64 bits with three records costs 5 W + 128, plus 2
# cycles to send each record (specification section 6) and its decisions,
# 154 in all, and every layout with a void session costs less.

[tasks]
range
load
reach

[options]
range: mode prove
load: mode bmc
load: depth 171
reach: mode cover
reach: depth 70
range: timeout 900
load: timeout 300
reach: timeout 900

[engines]
range: abc pdr
load: abc bmc3
reach: smtbmc yices

[script]
range: read_slang -D FORMAL -D CM_FUSE_LOAD_BOUND=164 --no-implicit-memories --top cm_fuse_top_formal -G LOAD_ONLY=0 cm_repair_pkg.sv cm_fuse_pkg.sv cm_fuse_chip_pkg.sv cm_rst_sync.sv cm_sync.sv cm_clk_gate.sv cm_gated_reg.sv cm_rf_1r1w_twin.sv cm_fuse_regs.sv cm_fuse_mac.sv cm_fuse_enc.sv cm_fuse_dec.sv cm_fuse_image.sv cm_fuse_dist.sv cm_fuse_ctrl_word.sv cm_fuse_ctrl_seq.sv cm_fuse_ctrl.sv cm_fuse_top.sv cm_fuse_mac_props.sv cm_fuse_mac_bind.sv cm_fuse_top_props.sv cm_fuse_top_bind.sv cm_fuse_top_formal.sv
load: read_slang -D FORMAL -D CM_FUSE_LOAD_BOUND=164 --no-implicit-memories --top cm_fuse_top_formal -G LOAD_ONLY=1 cm_repair_pkg.sv cm_fuse_pkg.sv cm_fuse_chip_pkg.sv cm_rst_sync.sv cm_sync.sv cm_clk_gate.sv cm_gated_reg.sv cm_rf_1r1w_twin.sv cm_fuse_regs.sv cm_fuse_mac.sv cm_fuse_enc.sv cm_fuse_dec.sv cm_fuse_image.sv cm_fuse_dist.sv cm_fuse_ctrl_word.sv cm_fuse_ctrl_seq.sv cm_fuse_ctrl.sv cm_fuse_top.sv cm_fuse_mac_props.sv cm_fuse_mac_bind.sv cm_fuse_top_props.sv cm_fuse_top_bind.sv cm_fuse_top_formal.sv
reach: read_slang -D FORMAL -D CM_FUSE_LOAD_BOUND=164 --no-implicit-memories --top cm_fuse_top_formal -G LOAD_ONLY=0 cm_repair_pkg.sv cm_fuse_pkg.sv cm_fuse_chip_pkg.sv cm_rst_sync.sv cm_sync.sv cm_clk_gate.sv cm_gated_reg.sv cm_rf_1r1w_twin.sv cm_fuse_regs.sv cm_fuse_mac.sv cm_fuse_enc.sv cm_fuse_dec.sv cm_fuse_image.sv cm_fuse_dist.sv cm_fuse_ctrl_word.sv cm_fuse_ctrl_seq.sv cm_fuse_ctrl.sv cm_fuse_top.sv cm_fuse_mac_props.sv cm_fuse_mac_bind.sv cm_fuse_top_props.sv cm_fuse_top_bind.sv cm_fuse_top_formal.sv
prep -top cm_fuse_top_formal
simplemap t:$logic_and a:src=*cm_clk_gate.sv* %i
formalff -declockgate
opt_clean
select -assert-none t:$dlatch t:$adlatch %u
select -assert-none t:$*dff* t:$*dff* w:clk_i %co1:+[CLK] %i %d
range: chformal -assert -remove c:*.a_top_load_time c:*.a_mac_*
range: cutpoint w:u_top.enc_len_done w:u_top.enc_len w:u_top.enc_records w:u_top.enc_session w:u_top.enc_img_req w:u_top.enc_img_mem w:u_top.enc_bit_valid w:u_top.enc_bit w:u_top.enc_bit_last
reach: cutpoint w:u_top.enc_len_done w:u_top.enc_len w:u_top.enc_records w:u_top.enc_session w:u_top.enc_img_req w:u_top.enc_img_mem w:u_top.enc_bit_valid w:u_top.enc_bit w:u_top.enc_bit_last
range: cutpoint w:u_top.dec_done w:u_top.dec_crc_ok w:u_top.dec_format_err w:u_top.dec_rd_valid w:u_top.dec_rd_word w:u_top.dec_rec_valid w:u_top.dec_rec_mem w:u_top.dec_rec_value
reach: cutpoint w:u_top.dec_done w:u_top.dec_crc_ok w:u_top.dec_format_err w:u_top.dec_rd_valid w:u_top.dec_rd_word w:u_top.dec_rec_valid w:u_top.dec_rec_mem w:u_top.dec_rec_value
range: cutpoint w:u_top.cap_ready w:u_top.cap_busy w:u_top.ev_unrepairable w:u_top.ev_absent w:u_top.img_rd_gnt w:u_top.img_entry w:u_top.valid w:u_top.dirty w:u_top.pending
reach: cutpoint w:u_top.cap_ready w:u_top.cap_busy w:u_top.ev_unrepairable w:u_top.ev_absent w:u_top.img_rd_gnt w:u_top.img_entry w:u_top.valid w:u_top.dirty w:u_top.pending
range: cutpoint w:u_top.dist_rd_req w:u_top.dist_rd_mem w:u_top.dist_held w:u_top.rep_valid w:u_top.rep_mem_o w:u_top.rep_repair_o
reach: cutpoint w:u_top.dist_rd_req w:u_top.dist_rd_mem w:u_top.dist_held w:u_top.rep_valid w:u_top.rep_mem_o w:u_top.rep_repair_o
load: chformal -assert -remove c:*.a_top_pulse_* c:*.a_top_quiet_in_reset c:*.a_mac_* c:*.a_top_load_time
load: cutpoint w:u_top.img_entry w:u_top.dec_crc_ok w:u_top.dec_rec_value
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
cm_fuse_top_bind.sv
cm_fuse_top_formal.sv
