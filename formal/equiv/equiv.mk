# Port equivalence of one unit with the same unit at EQUIV_BASE, from reset, outside CI.
# EQUIV_REV checks a commit or branch instead of this tree's files, and EQUIV_FLAGS
# passes parameters, defines, RAM cuts, depth and the unbounded proof (see equiv.py --help).
equiv-%:
	@test -n "$(EQUIV_BASE)" || { echo "EQUIV_BASE is not set"; exit 1; }
	$(PYTHON) formal/equiv/equiv.py --unit $* --base $(EQUIV_BASE) $(if $(EQUIV_REV),--rev $(EQUIV_REV)) \
	  $(EQUIV_FLAGS) --out $(abspath $(BUILD_DIR))/equiv/$*
