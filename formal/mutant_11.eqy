# Row 11 of the mutant table against one sequencer slot, default UCODE_DEPTH

[gold]
read_slang --top rl_seq_equiv rtl/common/rl_pkg.sv rtl/common/rl_slot_if.sv rtl/common/rl_ucode_if.sv rtl/seq/rl_seq_rom.sv rtl/seq/rl_seq.sv formal/rl_seq_equiv.sv

[gate]
read_slang --top rl_seq_equiv rtl/common/rl_pkg.sv rtl/common/rl_slot_if.sv rtl/common/rl_ucode_if.sv rtl/seq/rl_seq_rom.sv mutant/rtl/seq/rl_seq.sv formal/rl_seq_equiv.sv

[script]
prep -top rl_seq_equiv
flatten
memory_map
opt_clean

# Start pausing, which the mutant changes, and the slot state, which decides when pausing is
# read, from their reset values
select -assert-count 2 w:u_seq.state w:u_seq.pausing
setattr -set init 2'b00 w:u_seq.state
setattr -set init 1'b0 w:u_seq.pausing

# Keep pausing, the run state and the decisions taken from it inside each partition, so that
# a partition sees the whole path from start_accept through STATE_LOAD to STATE_RUN.
# The interface copies of the ports are left unmatched only to save partitions.
[match *]
gold-nomatch u_seq.pausing
gate-nomatch u_seq.pausing
gold-nomatch u_seq.state
gate-nomatch u_seq.state
gold-nomatch u_seq.start_accept
gate-nomatch u_seq.start_accept
gold-nomatch u_seq.running
gate-nomatch u_seq.running
gold-nomatch u_seq.cursor_ready
gate-nomatch u_seq.cursor_ready
gold-nomatch u_seq.enter
gate-nomatch u_seq.enter
gold-nomatch slots.*
gate-nomatch slots.*
gold-nomatch ucode.*
gate-nomatch ucode.*

# Prove every partition with pdr, which is unbounded. The sat strategy passed a partition
# of this design that is not equivalent (pausing matched by name), so it is not used.
[strategy pdr]
use sby
engine abc pdr
