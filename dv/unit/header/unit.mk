# Register header against the package

TEST_TARGETS += test-header

HEADER_CFLAGS := -std=c99 -pedantic-errors -Wall -Wextra -Werror -I$(CURDIR)/include
HEADER_SOURCES := rtl/hn_pkg.sv dv/unit/header/tb_hn_header.sv dv/unit/header/hn_header_dpi.c

.PHONY: test-header
test-header:
	@$(call need_files,include/hn_regs.h $(HEADER_SOURCES),test-header)
	@echo "header: compiling the header as C99"
	@mkdir -p $(SIM_DIR)/header
	$(CC) $(HEADER_CFLAGS) -c dv/unit/header/hn_header_dpi.c -o $(SIM_DIR)/header/hn_header_c99.o
	$(call hn_vbuild,header,tb_hn_header,-CFLAGS -I$(CURDIR)/include $(HEADER_SOURCES))
	$(call hn_vrun,header,1)
