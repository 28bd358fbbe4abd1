[tasks]
lanes8
lanes16

[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
lanes8: read_slang --top shift_formal -G LANES=8 pud_shift.v shift_formal.sv
lanes16: read_slang --top shift_formal -G LANES=16 pud_shift.v shift_formal.sv
prep -top shift_formal

[files]
rtl/engine/pud_shift.v
formal/shift/shift_formal.sv
