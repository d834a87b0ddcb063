# =============================================================================
# 19.eqy : descrambler with the error flag reset to 1
# =============================================================================

[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_fifo.sv dv/mutants/eqy/cdm_ram_1r1w_gated.sv dv/mutants/eqy/cdm_ram_1r1w_core.sv rtl/outer/cdm_outer_pkg.sv rtl/outer/cdm_outer_sync.sv rtl/outer/cdm_outer_forney.sv rtl/outer/cdm_outer_rs_syn.sv rtl/outer/cdm_outer_rs_kes.sv rtl/outer/cdm_outer_rs_chien.sv rtl/outer/cdm_outer_descr.sv rtl/outer/cdm_outer_pfifo.sv rtl/outer/cdm_outer.sv --top cdm_outer
blackbox cdm_ram_1r1w_core* cdm_fifo* cdm_outer_sync* cdm_outer_forney* cdm_outer_rs_*
hierarchy -top cdm_outer
flatten
prep -top cdm_outer

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/common/cdm_fifo.sv dv/mutants/eqy/cdm_ram_1r1w_gated.sv dv/mutants/eqy/cdm_ram_1r1w_core.sv rtl/outer/cdm_outer_pkg.sv rtl/outer/cdm_outer_sync.sv rtl/outer/cdm_outer_forney.sv rtl/outer/cdm_outer_rs_syn.sv rtl/outer/cdm_outer_rs_kes.sv rtl/outer/cdm_outer_rs_chien.sv MUTANT_COPY rtl/outer/cdm_outer_pfifo.sv rtl/outer/cdm_outer.sv --top cdm_outer
blackbox cdm_ram_1r1w_core* cdm_fifo* cdm_outer_sync* cdm_outer_forney* cdm_outer_rs_*
hierarchy -top cdm_outer
flatten
prep -top cdm_outer

# The error flag is compared where the packet RAM takes it, together with
# the valid flag that gates the write
[match cdm_outer]
gold-nomatch ts_error
gate-nomatch ts_error
gold-nomatch ts_valid
gate-nomatch ts_valid
gold-nomatch u_descr.o_error
gate-nomatch u_descr.o_error
gold-nomatch u_descr.o_valid
gate-nomatch u_descr.o_valid
gold-nomatch u_pfifo.i_error
gate-nomatch u_pfifo.i_error
gold-nomatch u_pfifo.i_valid
gate-nomatch u_pfifo.i_valid
gold-nomatch u_pfifo.write_word
gate-nomatch u_pfifo.write_word
gold-nomatch u_pfifo.u_packet_ram.i_wdata
gate-nomatch u_pfifo.u_packet_ram.i_wdata

# One partition per net keeps the run short. The write enable is compared
# in the partition of the RAM data, which it gates.
[collect cdm_outer]
join *
bind u_pfifo.write_enable
bind u_pfifo.u_packet_ram.i_we

[strategy induction]
use sby
depth 4

[strategy pdr]
use sby
engine abc pdr
