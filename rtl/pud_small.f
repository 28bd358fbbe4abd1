+incdir+rtl/include
+define+PUD_SMALL
rtl/common/pud_ram_1r1w.v
rtl/common/pud_ram_1rw.v
rtl/common/pud_fifo.v
rtl/common/pud_skid.v
rtl/top/pud_top.v
