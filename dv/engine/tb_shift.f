../../rtl/engine/pud_shift.v
../checkers/pud_shift_chk.sv
tb_shift.sv
