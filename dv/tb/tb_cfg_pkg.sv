// Testbench memory configurations

package tb_cfg_pkg;
  import rl_pkg::*;

  function automatic mem_cfg_t make_mem(int depth, int width, int mux_log2, bit serial, int weight,
                                        int group);
    mem_cfg_t cfg;
    cfg.depth = DEPTH_W'(depth);
    cfg.width = WIDTH_W'(width);
    cfg.mux_log2 = MUX_LOG2_W'(mux_log2);
    cfg.serial = serial;
    cfg.weight = WEIGHT_W'(weight);
    cfg.group = GROUP_W'(group);
    return cfg;
  endfunction

`ifdef CFG_CORNER
  localparam string CFG_NAME = "corner";
  localparam int NUM_MEM = 4;

  // 4 words with 16K words, mux 4 with mux 16
  function automatic mem_cfg_t table_entry(int index);
    case (index)
      0: return make_mem(4, 4, 0, 1'b0, 1, 0);
      1: return make_mem(16384, 2, 3, 1'b0, 2, 0);
      2: return make_mem(1024, 8, 2, 1'b0, 1, 1);
      default: return make_mem(256, 16, 4, 1'b0, 1, 1);
    endcase
  endfunction

`elsif CFG_MANY
  localparam string CFG_NAME = "many";
  localparam int NUM_MEM = 64;

  // Small memories, group 7 serial
  function automatic mem_cfg_t table_entry(int index);
    int depth;
    int mux_log2;
    depth = 16 << (index % 3);
    mux_log2 = (index / 3) % 3;
    return make_mem(depth, 8 + (index % 9), mux_log2, index % 8 == 7, 1, index % 8);
  endfunction

`elsif CFG_NETLIST
  localparam string CFG_NAME = "netlist";
  localparam int NUM_MEM = 3;

  // Memory table of the layout wrapper
  function automatic mem_cfg_t table_entry(int index);
    case (index)
      0: return make_mem(256, 32, 0, 1'b0, 2, 0);
      1: return make_mem(64, 21, 0, 1'b0, 1, 0);
      default: return make_mem(128, 64, 0, 1'b1, 2, 1);
    endcase
  endfunction

`elsif CFG_SLOTS
  localparam string CFG_NAME = "slots";
  localparam int NUM_MEM = 10;

  // Ten groups of one memory each, group 5 serial, group 8 of weight 2
  function automatic mem_cfg_t table_entry(int index);
    case (index)
      0: return make_mem(16, 8, 1, 1'b0, 1, 0);
      1: return make_mem(32, 16, 2, 1'b0, 1, 1);
      2: return make_mem(64, 9, 0, 1'b0, 1, 2);
      3: return make_mem(128, 36, 3, 1'b0, 1, 3);
      4: return make_mem(256, 4, 4, 1'b0, 1, 4);
      5: return make_mem(8, 12, 0, 1'b1, 1, 5);
      6: return make_mem(512, 18, 2, 1'b0, 1, 6);
      7: return make_mem(4, 144, 0, 1'b0, 1, 7);
      8: return make_mem(32, 24, 1, 1'b0, 2, 8);
      default: return make_mem(16, 40, 0, 1'b0, 1, 9);
    endcase
  endfunction

`elsif CFG_DEFAULT
  localparam string CFG_NAME = "default";
  localparam int NUM_MEM = DEFAULT_NUM_MEM;

  function automatic mem_cfg_t table_entry(int index);
    return DEFAULT_MEM_TABLE[index];
  endfunction

`else
  localparam string CFG_NAME = "mixed";
  localparam int NUM_MEM = 9;

  // Five groups, groups 2 and 4 serial
  function automatic mem_cfg_t table_entry(int index);
    case (index)
      0: return make_mem(64, 32, 2, 1'b0, 2, 0);
      1: return make_mem(16, 72, 1, 1'b0, 1, 0);
      2: return make_mem(512, 8, 3, 1'b0, 2, 1);
      3: return make_mem(4, 144, 0, 1'b0, 1, 1);
      4: return make_mem(128, 16, 2, 1'b1, 1, 2);
      5: return make_mem(32, 9, 0, 1'b1, 1, 2);
      6: return make_mem(256, 21, 3, 1'b0, 3, 3);
      7: return make_mem(8, 40, 1, 1'b0, 1, 3);
      default: return make_mem(16, 8, 1, 1'b1, 1, 4);
    endcase
  endfunction
`endif

  function automatic mem_cfg_t [NUM_MEM-1:0] build_table();
    mem_cfg_t [NUM_MEM-1:0] table_out;
    for (int index = 0; index < NUM_MEM; index++) begin
      table_out[index] = table_entry(index);
    end
    return table_out;
  endfunction

  localparam mem_cfg_t [NUM_MEM-1:0] MEM_TABLE = build_table();

  // Mask of the groups that hold at least one memory
  function automatic logic [NUM_GROUP-1:0] used_groups();
    logic [NUM_GROUP-1:0] mask = '0;
    for (int index = 0; index < NUM_MEM; index++) begin
      mask[MEM_TABLE[index].group] = 1'b1;
    end
    return mask;
  endfunction

endpackage
