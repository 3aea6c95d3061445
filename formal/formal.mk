# Formal proofs. `make formal` runs every SymbiYosys task under formal/ and prints one line
# per property; `make formal-twins` runs unit testbenches with the proofs' simulation twins.
# The simulator command comes from SIM_RUN in the tools include.

FORMAL_JOBS ?= 4
FORMAL_OUT ?= build/formal
FORMAL_TIMEOUT ?= 900
FORMAL_SBY = $(sort $(wildcard formal/*/*.sby))

.PHONY: formal formal-twins

formal:
	rm -rf $(FORMAL_OUT)/proofs
	python3 formal/run_formal.py --out $(FORMAL_OUT)/proofs --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT) --known formal/known_failures.txt $(FORMAL_SBY)

formal-twins:
	rm -rf $(FORMAL_OUT)/twins
	python3 formal/run_formal.py --twins --out $(FORMAL_OUT)/twins --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_TIMEOUT) --run '$(SIM_RUN)'
