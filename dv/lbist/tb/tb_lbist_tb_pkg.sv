// Logic BIST testbench types

package tb_lbist_tb_pkg;

  // What a clock monitor saw since its last clear
  typedef struct packed {
    int     errors;
    int     all_errors;
    int     capture_trains;
    int     capture_pulses;
    int     bad_trains;
    int     shift_pulses;
    int     dom_pulses;
    int     window_errors;
    int     width_errors;
    int     spacing_errors;
    int     functional_missing;
    int     longest_train;
    int     last_train_length;
    longint min_width;
    longint last_spacing;
    longint last_dom_pulse;
    longint last_dom_pulse_cycle;
    longint last_shift_pulse;
  } clock_report_t;

endpackage
