# Code tables: the generated ROM and model tables against their generator, and their regeneration
TESTS += ldpc_tables
LDPC_TESTS += ldpc_tables

.PHONY: test-ldpc_tables ldpc-tables

test-ldpc_tables:
	@dv/scripts/run_test.sh ldpc_tables $(PYTHON) dv/ldpc/scripts/gen_code_tables.py --check

ldpc-tables:
	$(PYTHON) dv/ldpc/scripts/gen_code_tables.py --verbose
