// The debug tests by name (+debug_test=<name>; the program is dv/tests/cases/debug_<name>.S,
// debug_mode for "mode"); null for an unknown name.
class wh_debug_tests;

  static function wh_debug_seq create(string name);
    wh_debug_halt_test halt_t;
    wh_debug_reset_test reset_t;
    wh_debug_abstract_test abstract_t;
    wh_debug_progbuf_test progbuf_t;
    wh_debug_dmrom_test dmrom_t;
    wh_debug_sba_test sba_t;
    wh_debug_step_test step_t;
    wh_debug_trigger_test trigger_t;
    wh_debug_dtrig_test dtrig_t;
    wh_debug_ndmreset_test ndmreset_t;
    wh_debug_mode_test mode_t;
    unique case (name)
      "halt": begin
        halt_t = new();
        return halt_t;
      end
      "reset": begin
        reset_t = new();
        return reset_t;
      end
      "abstract": begin
        abstract_t = new();
        return abstract_t;
      end
      "progbuf": begin
        progbuf_t = new();
        return progbuf_t;
      end
      "dmrom": begin
        dmrom_t = new();
        return dmrom_t;
      end
      "sba": begin
        sba_t = new();
        return sba_t;
      end
      "step": begin
        step_t = new();
        return step_t;
      end
      "trigger": begin
        trigger_t = new();
        return trigger_t;
      end
      "dtrig": begin
        dtrig_t = new();
        return dtrig_t;
      end
      "ndmreset": begin
        ndmreset_t = new();
        return ndmreset_t;
      end
      "mode": begin
        mode_t = new();
        return mode_t;
      end
      default: return null;
    endcase
  endfunction

endclass
