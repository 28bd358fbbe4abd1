rtl/frontend/pud_fe_divider.v
rtl/frontend/pud_fe_lifting.v
rtl/frontend/pud_fe_uci.v
rtl/frontend/pud_fe_fetch.v
rtl/frontend/pud_fe_calc.v
rtl/frontend/pud_fe_srec_out.v
rtl/frontend/pud_fe_hblk_out.v
rtl/frontend/pud_fe_ecmd_out.v
rtl/frontend/pud_frontend.v
