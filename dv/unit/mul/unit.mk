# Unit test of the pipelined multiplier (wh_mul); the recipe is defined in dv/unit/exec.
.PHONY: test-mul
UNIT_TESTS += test-mul

test-mul:
	$(call exec_unit_run,mul,tb_mul,dv/unit/mul/tb_mul.sv)
