[tasks]
prove
weak
cover

[options]
prove: mode prove
prove: depth 4
weak: mode bmc
weak: depth 40
weak: expect fail
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc yices
weak: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -I. pud_crc_rom.v pud_ldpc_crc.v pud_ldpc_stop.v stop_formal.sv --top stop_formal
cover: read_slang -I. pud_crc_rom.v pud_ldpc_crc.v pud_ldpc_stop.v stop_formal.sv --top stop_formal
weak: read_slang -I. -DSTOP_WEAK_DELAY pud_crc_rom.v pud_ldpc_crc.v pud_ldpc_stop.v stop_formal.sv --top stop_formal
hierarchy -top stop_formal
proc
flatten
# The CRC result depends on the decoded bits only, so it is left free
cutpoint w:u_stop.crc_pass
prep -top stop_formal
memory_map -formal
opt_clean
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/include/pud_defs.vh
rtl/engine/pud_crc_rom.v
rtl/engine/pud_ldpc_crc.v
rtl/engine/pud_ldpc_stop.v
formal/engine/stop_formal.sv
