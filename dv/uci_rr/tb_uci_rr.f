+incdir+../../rtl/include
../../rtl/common/pud_fifo.v
../../rtl/common/pud_skid.v
../../rtl/common/pud_ram_1r1w.v
../models/fakeregfile_128x64.v
../models/fakeregfile_32x46.v
../models/fakeregfile_64x64.v
../../rtl/uci_rr/pud_uci_rr_sum.v
../../rtl/uci_rr/pud_uci_rr_fold.v
../../rtl/uci_rr/pud_uci_rr_tri.v
../../rtl/uci_rr/pud_uci_rr_flush.v
../../rtl/uci_rr/pud_uci_rr_seg.v
../../rtl/uci_rr/pud_uci_rr.v
../checkers/pud_stream_chk.sv
../checkers/pud_fifo_chk.sv
../checkers/pud_common_bind.sv
../checkers/pud_uci_rr_chk.sv
../checkers/pud_uci_rr_bind.sv
tb_uci_rr.sv
