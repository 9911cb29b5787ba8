# Software (sw/): build check of every file for the cluster's cores and a host run of the register
# driver against a register model (dv/sw/driver_check.c). Objects in $(BUILD)/sw/.
#   1. every sw/*.c and sw/*.S compiled for rv32imac_zicsr_zifencei_zba_zbb, freestanding,
#      warnings as errors;
#   2. the driver, the split-lock and the re-synchronization routines reference no outside
#      symbol (no C library, no libgcc); boot.o references only main and the split-lock
#      reload (the re-synchronization routines weakly);
#   3. the objects link into one image with the toolchain's default script (main, which the
#      application supplies, is bound to _start for this check only);
#   4. the driver and driver_check.c built for the host with warnings as errors and run.
# Any step that fails, or a missing tool, ends the test with a FAIL line.

SW_RV_CC    ?= riscv64-unknown-elf-gcc
SW_RV_NM    ?= riscv64-unknown-elf-nm
SW_HOST_CC  ?= gcc
SW_RV_FLAGS := -march=rv32imac_zicsr_zifencei_zba_zbb -mabi=ilp32 -Wall -Wextra -Werror \
               -ffreestanding -nostdlib -O2 -Isw
SW_HOST_FLAGS := -std=c99 -Wall -Wextra -Werror -pedantic -O1 -Isw
SW_SOURCES  := $(sort $(wildcard sw/*.c sw/*.S))
SW_BUILD    := $(BUILD)/sw

TESTS += sw_build

test_sw_build:
	@mkdir -p $(SW_BUILD)
	@set -e; fail() { echo "FAIL sw_build: $$1"; exit 1; }; \
	[ -n "$(SW_SOURCES)" ] || fail "no source in sw/"; \
	for f in $(SW_SOURCES); do \
	  o=$(SW_BUILD)/$$(basename $$f).o; \
	  echo "rv32: $$f"; \
	  $(SW_RV_CC) $(SW_RV_FLAGS) -c $$f -o $$o || fail "cross-compiling $$f"; \
	done; \
	for o in dl_cluster.c.o split_lock.S.o resync.S.o; do \
	  undef=$$($(SW_RV_NM) -u $(SW_BUILD)/$$o) || fail "nm $$o"; \
	  [ -z "$$undef" ] || fail "$$o references outside symbols: $$undef"; \
	done; \
	undef=$$($(SW_RV_NM) -u $(SW_BUILD)/boot.S.o | awk '$$1 == "U" {print $$2}' | sort | xargs); \
	[ "$$undef" = "dl_split_helper_restore main" ] || fail "boot.S.o references: $$undef"; \
	echo "rv32: link check"; \
	$(SW_RV_CC) $(SW_RV_FLAGS) -Wl,-e,_start -Wl,--defsym,main=_start \
	  $(addprefix $(SW_BUILD)/,$(addsuffix .o,$(notdir $(SW_SOURCES)))) \
	  -o $(SW_BUILD)/sw_link_check.elf || fail "linking the image"; \
	echo "host: driver_check"; \
	$(SW_HOST_CC) $(SW_HOST_FLAGS) sw/dl_cluster.c dv/sw/driver_check.c \
	  -o $(SW_BUILD)/driver_check || fail "building driver_check for the host"; \
	$(SW_BUILD)/driver_check || fail "driver_check"; \
	echo "PASS sw_build: $(words $(SW_SOURCES)) files for rv32, driver checked on the host"
