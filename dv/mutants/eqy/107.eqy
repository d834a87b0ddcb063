# =============================================================================
# 107.eqy : common-phase turn with the held force flag reset to 1
# =============================================================================

# The held flag is compared where the input stage reads it, at a first cell
# leaving the CORDIC. Both sides start from their own state after reset, the
# copy with the flag set. The valid and tag pipelines of the CORDIC are taken
# into the flag's partition, so that the proof sees that every first cell
# leaving the CORDIC entered it after the last reset or flush, and set the
# flag on its way in.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/chest/cdm_chest_pkg.sv rtl/common/cdm_cordic.sv rtl/chest/cdm_chest_turn.sv dv/mutants/eqy/cdm_chest_turn_read.sv --top cdm_chest_turn_read
hierarchy -top cdm_chest_turn_read
flatten
prep -top cdm_chest_turn_read
memory_map
opt_clean
setattr -set init 1'd0 w:u_turn.o_interp_force
setattr -set init 1'd0 w:read_force_r
setundef -init -zero

[gate]
read_slang --keep-hierarchy -D SYNTHESIS rtl/cdm_pkg.sv rtl/chest/cdm_chest_pkg.sv rtl/common/cdm_cordic.sv MUTANT_COPY dv/mutants/eqy/cdm_chest_turn_read.sv --top cdm_chest_turn_read
hierarchy -top cdm_chest_turn_read
flatten
prep -top cdm_chest_turn_read
memory_map
opt_clean
setattr -set init 1'd1 w:u_turn.o_interp_force
setattr -set init 1'd0 w:read_force_r
setundef -init -zero

[match cdm_chest_turn_read]
gold-nomatch u_turn.o_interp_force
gate-nomatch u_turn.o_interp_force
gold-nomatch held_force
gate-nomatch held_force
gold-nomatch read_force_r
gate-nomatch read_force_r
gold-nomatch out_valid
gate-nomatch out_valid
gold-nomatch out_cell
gate-nomatch out_cell
gold-nomatch u_turn.o_cell_valid
gate-nomatch u_turn.o_cell_valid
gold-nomatch u_turn.o_cell
gate-nomatch u_turn.o_cell
gold-nomatch u_turn.turned_valid
gate-nomatch u_turn.turned_valid
gold-nomatch u_turn.turned_tag
gate-nomatch u_turn.turned_tag
gold-nomatch u_turn.u_turn.o_valid
gate-nomatch u_turn.u_turn.o_valid
gold-nomatch u_turn.u_turn.o_tag
gate-nomatch u_turn.u_turn.o_tag
gold-nomatch u_turn.u_turn.valid_r*
gate-nomatch u_turn.u_turn.valid_r*
gold-nomatch u_turn.u_turn.tag_r*
gate-nomatch u_turn.u_turn.tag_r*

[strategy induction]
use sby
depth 24

[strategy pdr]
use sby
engine abc pdr
