// Scheduler lane to collar to comparator lane, one memory

interface rl_collar_if;
  import rl_pkg::*;

  // Lane request, registered in rl_sched
  logic test_mode;
  collar_req_t req;

  // Read data, COLLAR_LAT cycles after the request
  logic [DATA_W-1:0] read_data;
  logic serial_out;

  modport sched(output test_mode, req);
  modport collar(input test_mode, req, output read_data, serial_out);
  modport ora(input test_mode, req, read_data, serial_out);
endinterface
