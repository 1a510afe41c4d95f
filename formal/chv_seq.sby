# =============================================================================
# chv_seq.sby : proofs of the sequencer's hazards and commit rule
# =============================================================================

# Every proof runs the whole window of four entries behind a legal issue unit
# and two units (integer and multiplier). Ranges lie within EGs 0 to 7 (v0 and
# v1) with any bounds and whole flags, and op, vtype, vl and vstart are 0.
# The proofs in the table below are unbounded (k-induction at depth 4) unless
# a depth is given.
#
#   raw       read limits are sound, also for the mask operand
#   war       write limits are sound against older readers and writers
#   commit    may_write, commit order, one uncommitted writer
#   window    allocation, free, flush mask and dispatch
#   stop      nothing younger than the halted entry, halt answer, no write
#             by the halted entry once answered
#   progress  done within 16 cycles of the commit, with every unit taking
#             one EG step per cycle once the limits allow (bounded, depth 24)
#   reach     a committed entry finishes behind an older one (cover, depth 14)
#
# The unbounded proofs leave the work bound free (cutpoint), so commit_ok may
# pass or refuse an entry at any bound and the proof covers every choice.
#
# The harness's issue unit sends no resolve while the halt is requested, as
# the real one does. The stop proof needs this rule, because the sequencer
# answers at once for an unresolved entry.

[tasks]
raw      unbounded
war      unbounded
commit   unbounded
window   unbounded
stop     unbounded
progress bounded
reach    bounded

[options]
unbounded: mode prove
unbounded: depth 4
progress: mode bmc
progress: depth 24
reach: mode cover
reach: depth 14
# The bounded progress proof has the longest last steps, so it gets a longer
# limit of its own
timeout 420
progress: timeout 1800

[engines]
smtbmc bitwuzla

[script]
raw:      read_slang -D FORMAL -D CHV_SEQ_GROUPS=33 --top chv_seq_formal chv_pkg.sv chv_seq_work.sv chv_seq_halt.sv chv_seq_limits.sv chv_sequencer.sv chv_seq_props.sv chv_seq_bind.sv chv_seq_formal.sv
war:      read_slang -D FORMAL -D CHV_SEQ_GROUPS=34 --top chv_seq_formal chv_pkg.sv chv_seq_work.sv chv_seq_halt.sv chv_seq_limits.sv chv_sequencer.sv chv_seq_props.sv chv_seq_bind.sv chv_seq_formal.sv
commit:   read_slang -D FORMAL -D CHV_SEQ_GROUPS=36 --top chv_seq_formal chv_pkg.sv chv_seq_work.sv chv_seq_halt.sv chv_seq_limits.sv chv_sequencer.sv chv_seq_props.sv chv_seq_bind.sv chv_seq_formal.sv
window:   read_slang -D FORMAL -D CHV_SEQ_GROUPS=40 --top chv_seq_formal chv_pkg.sv chv_seq_work.sv chv_seq_halt.sv chv_seq_limits.sv chv_sequencer.sv chv_seq_props.sv chv_seq_bind.sv chv_seq_formal.sv
stop:     read_slang -D FORMAL -D CHV_SEQ_GROUPS=48 --top chv_seq_formal chv_pkg.sv chv_seq_work.sv chv_seq_halt.sv chv_seq_limits.sv chv_sequencer.sv chv_seq_props.sv chv_seq_bind.sv chv_seq_formal.sv
bounded:  read_slang -D FORMAL -D CHV_SEQ_PROGRESS -D CHV_SEQ_GROUPS=64 --top chv_seq_formal chv_pkg.sv chv_seq_work.sv chv_seq_halt.sv chv_seq_limits.sv chv_sequencer.sv chv_seq_props.sv chv_seq_bind.sv chv_seq_formal.sv
prep -top chv_seq_formal
unbounded: cutpoint w:u_seq.u_work.ready_r
unbounded: opt_clean

# Paths are taken from the top of the repository, where make runs
[files]
rtl/chv_pkg.sv
rtl/chv_seq_work.sv
rtl/chv_seq_halt.sv
rtl/chv_seq_limits.sv
rtl/chv_sequencer.sv
formal/chv_seq_props.sv
formal/chv_seq_bind.sv
formal/chv_seq_formal.sv
