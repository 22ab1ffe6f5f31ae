# =============================================================================
# replay.sby : replay window, Ack/Nak rule and tail proofs
# =============================================================================

# window: unbounded, both RAMs give free read data
# tail:   bounded, tail properties only, behavioural index, buffer and index
#         narrowed in a copy of the package that formal.mk makes
# wrap:   cover of a tail that passes the end of the narrowed buffer

[tasks]
window
tail
wrap

[options]
window: mode  prove
window: depth 3
tail:   mode  bmc
tail:   depth 12
wrap:   mode  cover
wrap:   depth 12
timeout 1500

[engines]
smtbmc bitwuzla

[script]
window: read_slang -DFORMAL -DFRP_NO_ASSERT --top frp_formal_replay frp_pkg.sv frp_fifo.sv frp_ram_sp.sv frp_ram_1r1w.sv frp_replay_store.sv frp_replay_read.sv frp_replay.sv frp_formal_replay.sv
tail: read_slang -DFORMAL -DFRP_NO_ASSERT -DFRP_FORMAL_INDEX -DFRP_FORMAL_TAIL --top frp_formal_replay frp_pkg.sv frp_fifo.sv frp_ram_sp.sv frp_ram_1r1w.sv frp_replay_store.sv frp_replay_read.sv frp_replay.sv frp_formal_replay.sv
wrap: read_slang -DFORMAL -DFRP_NO_ASSERT -DFRP_FORMAL_INDEX -DFRP_FORMAL_TAIL --top frp_formal_replay frp_pkg.sv frp_fifo.sv frp_ram_sp.sv frp_ram_1r1w.sv frp_replay_store.sv frp_replay_read.sv frp_replay.sv frp_formal_replay.sv
prep -top frp_formal_replay

[files]
window:    rtl/common/frp_pkg.sv
tail:      build/formal/narrow/frp_pkg.sv
wrap:      build/formal/narrow/frp_pkg.sv
rtl/common/frp_assert.svh
rtl/common/frp_fifo.sv
dv/formal/ram/frp_ram_sp.sv
window:    dv/formal/ram/frp_ram_1r1w.sv
tail:      rtl/common/frp_ram_1r1w.sv
wrap:      rtl/common/frp_ram_1r1w.sv
rtl/replay/frp_replay_store.sv
rtl/replay/frp_replay_read.sv
rtl/replay/frp_replay.sv
dv/formal/frp_formal_replay.sv
