TESTS += crc_deseg

CRC_DESEG_VEC := $(abspath $(BUILD_DIR))/crc_deseg/vec-$(SEED)

$(CRC_DESEG_VEC)/sizes.hex: dv/crc_deseg/crc_deseg_ref.py
	$(PYTHON) dv/crc_deseg/crc_deseg_ref.py --out $(CRC_DESEG_VEC) --seed $(SEED)

test-crc_deseg: $(CRC_DESEG_VEC)/sizes.hex
	$(call sim_test,crc_deseg,dv/crc_deseg/tb_crc_deseg.f,tb_crc_deseg,+vec=$(CRC_DESEG_VEC))
