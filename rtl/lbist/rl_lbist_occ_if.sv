// Controller to one OCC, clk levels

interface rl_lbist_occ_if;

  // Controller to OCC; two_pulse is static during a session
  logic test_mode;
  logic request;
  logic two_pulse;

  // OCC to controller, synchronized into clk inside the OCC
  logic test_ack;
  logic done;

  modport ctrl(output test_mode, request, two_pulse, input test_ack, done);
  modport occ(input test_mode, request, two_pulse, output test_ack, done);
endinterface
