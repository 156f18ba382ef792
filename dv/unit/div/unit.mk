# Unit test of the iterative divider (wh_div); the recipe is defined in dv/unit/exec.
.PHONY: test-div
UNIT_TESTS += test-div

test-div:
	$(call exec_unit_run,div,tb_div,dv/unit/div/tb_div.sv)
