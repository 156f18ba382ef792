# Unit bench of decode (RVC expansion, decoder, decode redirect, MOP detector, table and
# formation) against the bench's models, both configurations, assertions bound.
DECODE_TB_SRCS := dv/unit/decode/tb_decode_pkg.sv dv/unit/decode/tb_decode.sv
DECODE_CHK_SRCS := dv/assertions/decode/wh_decode_chk.sv dv/assertions/decode/wh_decode_bind.sv

.PHONY: test-decode $(addprefix test-decode-,$(CONFIGS))
UNIT_TESTS += $(addprefix test-decode-,$(CONFIGS))

test-decode: $(addprefix test-decode-,$(CONFIGS))

$(addprefix test-decode-,$(CONFIGS)): test-decode-%:
	@mkdir -p $(BUILD)/decode-$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal --build-jobs 2 --top-module tb \
	  --x-assign unique --x-initial unique \
	  -Mdir $(BUILD)/decode-$* $(CONFIG_DEFINES_$*) -Idv/unit/decode \
	  -f rtl/common/common.f -f rtl/interfaces/interfaces.f -f rtl/decode/decode.f \
	  $(DECODE_CHK_SRCS) $(DECODE_TB_SRCS) -o Vtb > $(BUILD)/decode-$*.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/decode-$*.build.log; exit 1; }
	$(BUILD)/decode-$*/Vtb +verilator+rand+reset+2 +verilator+seed+11 | tee $(BUILD)/decode-$*.log
	grep -q '^PASS decode' $(BUILD)/decode-$*.log
