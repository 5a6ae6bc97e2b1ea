.PHONY: unit-regs

unit-regs:
	$(PYTHON) dv/unit/regs/check_regs.py
