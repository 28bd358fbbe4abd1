+incdir+../../rtl/include
../../rtl/common/pud_fifo.v
../../rtl/common/pud_skid.v
../../rtl/ingest/pud_gold_jump.v
../../rtl/ingest/pud_ingest_plan.v
../../rtl/ingest/pud_ingest.v
../../rtl/ingest/pud_uci_pick.v
../../rtl/ingest/pud_uci_beat.v
../../rtl/ingest/pud_uci_lanes.v
../../rtl/ingest/pud_uci_class.v
../../rtl/ingest/pud_uci_pack.v
../../rtl/ingest/pud_uci_route.v
../../rtl/ingest/pud_uci_demux.v
../checkers/pud_stream_chk.sv
../checkers/pud_fifo_chk.sv
../checkers/pud_common_bind.sv
../checkers/pud_ingest_chk.sv
../checkers/pud_room_chk.sv
../checkers/pud_uci_demux_chk.sv
../checkers/pud_ingest_bind.sv
tb_ingest.sv
