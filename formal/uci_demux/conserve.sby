[tasks]
route
class

[options]
route: mode bmc
route: depth 18
class: mode bmc
class: depth 26

[engines]
smtbmc bitwuzla

[script]
route: read_slang --top route_formal pud_fifo.v pud_uci_pack.v pud_uci_route.v route_formal.sv
route: prep -top route_formal
class: read_slang --top class_formal pud_fifo.v pud_uci_pick.v pud_uci_beat.v pud_uci_lanes.v pud_uci_class.v class_formal.sv
class: prep -top class_formal

[files]
rtl/include/pud_defs.vh
rtl/include/pud_uci_group.vh
rtl/common/pud_fifo.v
rtl/ingest/pud_uci_pick.v
rtl/ingest/pud_uci_beat.v
rtl/ingest/pud_uci_lanes.v
rtl/ingest/pud_uci_class.v
rtl/ingest/pud_uci_pack.v
rtl/ingest/pud_uci_route.v
formal/uci_demux/route_formal.sv
formal/uci_demux/class_formal.sv
