[tasks]
order
order_l2
hold_three
live
live_left
live_reach
reach

[options]
order: mode prove
order: depth 6
order_l2: mode prove
order_l2: depth 6
hold_three: mode prove
hold_three: depth 6
live: mode bmc
live: depth 40
live_left: mode bmc
live_left: depth 40
live_reach: mode cover
live_reach: depth 20
reach: mode cover
reach: depth 24
reach: vcd off
multiclock off

[engines]
order: smtbmc bitwuzla
order_l2: smtbmc bitwuzla
hold_three: smtbmc bitwuzla
live: abc bmc3
live_left: abc bmc3
live_reach: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
order: read_slang -f files.f --top tsd_slot_rsv_formal
order_l2: read_slang -G L2Use=1 -f files.f --top tsd_slot_rsv_formal
hold_three: read_slang -G Agents=3 -G TagsUsed=2 -G Slots=3 -f files.f --top tsd_slot_rsv_formal
live: read_slang -G Live=1 -G TagsUsed=2 -G HoldCycles=1 -G TurnCycles=3 -f files.f --top tsd_slot_rsv_formal
live_left: read_slang -G Live=1 -G LeftOk=1 -G TagsUsed=2 -G HoldCycles=1 -G TurnCycles=3 -f files.f --top tsd_slot_rsv_formal
live_reach: read_slang -G Live=1 -G TagsUsed=2 -G HoldCycles=1 -G TurnCycles=3 -f files.f --top tsd_slot_rsv_formal
reach: read_slang -f files.f --top tsd_slot_rsv_formal
prep -top tsd_slot_rsv_formal

[file files.f]
tsd_pkg.sv
tsd_slot_rsv.sv
tsd_slot_rsv_formal.sv

[files]
rtl/tsd_pkg.sv
rtl/mem/tsd_slot_rsv.sv
formal/tsd_slot_rsv_formal.sv
