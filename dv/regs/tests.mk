TESTS += regs regs_top regs_top_ulsch
BUILD_DEPENDENT_TESTS += regs_top regs_top_ulsch

test-regs:
	$(call sim_test,regs,dv/regs/tb_regs.f,tb_regs,)

# The whole top, so the file list follows the build's own list
REGS_TOP_F := $(BUILD_DIR)/regs_top/tb_regs_top.f

test-regs_top: $(REGS_TOP_F)
	$(call sim_test,regs_top,$(REGS_TOP_F),tb_regs_top,)

$(REGS_TOP_F): $(RTL_F) dv/regs/tests.mk
	@mkdir -p $(dir $(REGS_TOP_F))
	@sed -e 's|^+incdir+rtl|+incdir+$(CURDIR)/rtl|' -e 's|^rtl/|$(CURDIR)/rtl/|' $(RTL_F) > $(REGS_TOP_F).tmp
	@for f in $(MACRO_MODELS) dv/checkers/pud_stream_chk.sv dv/checkers/pud_fifo_chk.sv \
	  dv/checkers/pud_common_bind.sv dv/checkers/pud_frontend_chk.sv dv/checkers/pud_regs_chk.sv \
	  dv/checkers/pud_cb_sched_chk.sv dv/checkers/pud_soft_chk.sv dv/regs/tb_regs_top.sv; do echo $(CURDIR)/$$f; done >> $(REGS_TOP_F).tmp
	@mv $(REGS_TOP_F).tmp $(REGS_TOP_F)

TEST_PREP += $(REGS_TOP_F)

test-regs_top_ulsch: $(REGS_TOP_F)
	$(call sim_test,regs_top_ulsch,$(REGS_TOP_F),tb_regs_top,+ulsch)
