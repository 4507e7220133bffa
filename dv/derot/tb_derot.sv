// Testbench that plays a cycle file into the derotator and records every output slot.
module tb_derot;
  import cup_pkg::*;

  localparam int unsigned FIELDS = 13;

  logic                     clk;
  logic                     rst_n;
  eslot_t                   eslot_in;
  loop_corr_t               loop;
  logic                     phase_load;
  logic       [PHASE_W-1:0] phase_value;
  eslot_t                   eslot_out;
  count_t                   sat_count;

  cup_derot u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_eslot      (eslot_in),
      .i_loop       (loop),
      .i_phase_load (phase_load),
      .i_phase_value(phase_value),
      .o_eslot      (eslot_out),
      .o_sat_count  (sat_count)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STIMULUS AND RECORD
  task automatic record(int out_file);
    $fwrite(out_file, "%0h %0h %0h %0h %0h %0h %0h %0h %0h\n", eslot_out.slot.valid,
            eslot_out.slot.gap, eslot_out.slot.data.i[15:0], eslot_out.slot.data.q[15:0],
            eslot_out.slot.t, $unsigned(eslot_out.fcw), $unsigned(eslot_out.delay), sat_count,
            eslot_out.slot.sw);
  endtask

  initial begin
    string dir;
    int    stim_file;
    int    out_file;
    int    fields;
    int    cycles;
    logic [63:0] word[FIELDS];

    if (!$value$plusargs("dir=%s", dir)) begin
      $fatal(1, "missing +dir");
    end
    stim_file = $fopen({dir, "/stim.txt"}, "r");
    out_file  = $fopen({dir, "/out.txt"}, "w");
    if (stim_file == 0 || out_file == 0) begin
      $fatal(1, "cannot open files in %s", dir);
    end

    rst_n       = 1'b0;
    eslot_in    = '0;
    loop        = '0;
    phase_load  = 1'b0;
    phase_value = '0;
    cycles      = 0;

    while (!$feof(
        stim_file
    )) begin
      fields = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          word[0],
          word[1],
          word[2],
          word[3],
          word[4],
          word[5],
          word[6],
          word[7],
          word[8],
          word[9],
          word[10],
          word[11],
          word[12]
      );
      if (fields != FIELDS) begin
        break;
      end
      @(negedge clk);
      record(out_file);
      rst_n                = word[0][0];
      eslot_in.slot.valid  = word[1][0];
      eslot_in.slot.gap    = word[2][0];
      eslot_in.slot.data.i = word[3][15:0];
      eslot_in.slot.data.q = word[4][15:0];
      eslot_in.slot.t      = word[5];
      eslot_in.fcw         = word[6][47:0];
      eslot_in.delay       = word[7];
      loop.fcw             = word[8][47:0];
      phase_load           = word[9][0];
      phase_value          = word[10][47:0];
      loop.update          = word[11][0];
      eslot_in.slot.sw     = word[12][0];
      cycles++;
    end

    // Drain the pipeline with idle slots
    repeat (64) begin
      @(negedge clk);
      eslot_in.slot.valid = 1'b0;
      eslot_in.slot.sw = 1'b0;
      loop.update = 1'b0;
      phase_load = 1'b0;
      record(out_file);
    end
    $fclose(out_file);
    $display("tb_derot: %0d cycles played", cycles);
    $finish;
  end

endmodule
