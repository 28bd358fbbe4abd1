rtl/crc_deseg/pud_crc_deseg_crc.v
rtl/crc_deseg/pud_crc_deseg.v
