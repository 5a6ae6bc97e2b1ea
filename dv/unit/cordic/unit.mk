CORDIC_TEST_DIR := build/unit-cordic

CORDIC_TEST_FLAGS = --cc --exe --build -j 2 --assert -Wno-fatal $(LINT_WAIVERS) +incdir+rtl/include \
	-CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/unit/cordic"

.PHONY: unit-cordic

unit-cordic: rtl/pzl_cordic.v rtl/pzl_ted_norm_recip.v dv/unit/cordic/norm_inputs.h \
	    dv/unit/cordic/tb_cordic.cpp dv/unit/cordic/tb_norm_recip.cpp
	@mkdir -p $(CORDIC_TEST_DIR)
	$(VERILATOR) $(CORDIC_TEST_FLAGS) rtl/pzl_cordic.v $(CURDIR)/dv/unit/cordic/tb_cordic.cpp \
	  --top-module pzl_cordic --Mdir $(CORDIC_TEST_DIR)/cordic -o tb_cordic \
	  > $(CORDIC_TEST_DIR)/build_cordic.log 2>&1 || { cat $(CORDIC_TEST_DIR)/build_cordic.log; exit 1; }
	$(VERILATOR) $(CORDIC_TEST_FLAGS) rtl/pzl_ted_norm_recip.v $(CURDIR)/dv/unit/cordic/tb_norm_recip.cpp \
	  --top-module pzl_ted_norm_recip --Mdir $(CORDIC_TEST_DIR)/norm_recip -o tb_norm_recip \
	  > $(CORDIC_TEST_DIR)/build_norm_recip.log 2>&1 || { cat $(CORDIC_TEST_DIR)/build_norm_recip.log; exit 1; }
	$(CORDIC_TEST_DIR)/cordic/tb_cordic
	$(CORDIC_TEST_DIR)/norm_recip/tb_norm_recip
