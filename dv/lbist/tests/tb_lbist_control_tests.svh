// Logic BIST control tests

  function automatic logic [APB_DATA_W-1:0] build_word();
    return APB_DATA_W'(NUM_CHAIN) | (APB_DATA_W'(NUM_SCAN_IN) << 9) |
        (APB_DATA_W'(NUM_SCAN_OUT) << 14) | (APB_DATA_W'(NUM_DOMAIN) << 19) |
        (APB_DATA_W'(BUILD_HAS_TDR) << 23);
  endfunction

  // Identification over APB and the TDR
  task automatic test_smoke();
    logic [APB_DATA_W-1:0] value;
    bit error;
    reset_dut();
    reg_read(REG_ID, value);
    check(value == ID_VALUE, $sformatf("ID 0x%08h", value));
    reg_read(REG_BUILD, value);
    check(value == build_word(), $sformatf("BUILD 0x%08h, expected 0x%08h", value, build_word()));
    reg_read(REG_MAX_SHIFT, value);
    check(value == MAX_SHIFT, $sformatf("MAX_SHIFT %0d", value));
    note("APB identification read");
    if (BUILD_HAS_TDR) begin
      tdr_read(REG_ID, value, error);
      check(!error && value == ID_VALUE, $sformatf("TDR ID 0x%08h error %0b", value, error));
      tdr_read(REG_BUILD, value, error);
      check(!error && value == build_word(), $sformatf("TDR BUILD 0x%08h", value));
      note("TDR identification read");
    end
  endtask

  task automatic run_control_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "lbist_smoke": test_smoke();
      default: found = 1'b0;
    endcase
  endtask
