# fulcrum-scan: lint, test and elaboration checks. `make lint test elab` is the CI command.
RTL_FILES := $(shell grep -v '^\s*\#' rtl/fulcrum_scan.f 2>/dev/null)
SV_FILES := $(shell find rtl tb -name '*.sv' 2>/dev/null | sort)
TB_KEYS := $(shell grep -v '^\s*\#' tb/tests.list 2>/dev/null | awk 'NF {print $$2}' | sort -u)
BUILD := build

.PHONY: lint lint-verilator lint-slang lint-format test elab clean

lint: lint-verilator lint-slang lint-format

# Verilator -Wall on the RTL; waivers (each with its reason) live in rtl/lint/verilator.vlt.
lint-verilator:
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f rtl/fulcrum_scan.f --top-module fulcrum_scan

# slang on the RTL, and on every testbench together with the RTL it compiles.
lint-slang:
	slang --quiet -f rtl/fulcrum_scan.f --top fulcrum_scan
	@set -e; for key in $(TB_KEYS); do \
	  echo "slang tb/$$key"; \
	  slang --quiet --timescale 1ns/1ps -Irtl -Itb/common -f tb/$$key/files.f --top tb_$$(basename $$key); \
	done

# Verible's formatter must leave every SystemVerilog file unchanged.
lint-format:
	verible-verilog-format --verify --inplace $(SV_FILES)

test:
	bash tb/run_tests.sh

# Yosys reads the whole design through read_slang and fails on latches, loops, undriven or
# multiply driven nets.
elab:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -p "read_slang -f rtl/fulcrum_scan.f --top fulcrum_scan; \
	  hierarchy -check -top fulcrum_scan; proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  tee -o $(BUILD)/elab_stat.txt stat"
	@echo "elab: no latch, loop, undriven or multiply driven net"

clean:
	rm -rf $(BUILD)
