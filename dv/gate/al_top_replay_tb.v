// Replays a Verilator +vectors recording on al_top, RTL or netlist, and checks the outputs
`timescale 1ns / 1ps

// The full netlist has one port a bit, so it sits behind a generated vector wrapper
`ifndef AL_REPLAY_DUT
`define AL_REPLAY_DUT al_top
`endif

module al_top_replay_tb;

  `include "al_defs.vh"
  `include "al_regs.vh"

  localparam real PERIOD = 12.5;
  localparam real DRIVE_AT = 1.0;
  localparam real SAMPLE_AT = PERIOD / 2 - 0.5;
  localparam FIELDS = 40;
  localparam ERRORS_SHOWN = 20;
  localparam HEADER = {
    "cycle rst_n s_red_tdata:64 s_red_tkeep:8 s_red_tlast s_red_tvalid s_red_tuser:8 ",
    "m_red_tready s_black_tdata:64 s_black_tkeep:8 s_black_tlast s_black_tvalid ",
    "m_black_tready m_exc_tready psel penable pwrite paddr:12 pwdata:32 pstrb:4 | ",
    "s_red_tready m_red_tdata:64 m_red_tkeep:8 m_red_tlast m_red_tvalid m_red_tuser:8 ",
    "s_black_tready m_black_tdata:64 m_black_tkeep:8 m_black_tlast m_black_tvalid ",
    "m_black_tuser m_exc_tdata:64 m_exc_tkeep:8 m_exc_tlast m_exc_tvalid prdata:32 pready ",
    "pslverr irq\n"
  };

  // Inputs
  reg clk;
  reg rst_n;
  reg [AL_DATA_W-1:0] s_red_tdata;
  reg [AL_KEEP_W-1:0] s_red_tkeep;
  reg s_red_tlast;
  reg s_red_tvalid;
  reg [AL_SA_W-1:0] s_red_tuser;
  reg m_red_tready;
  reg [AL_DATA_W-1:0] s_black_tdata;
  reg [AL_KEEP_W-1:0] s_black_tkeep;
  reg s_black_tlast;
  reg s_black_tvalid;
  reg m_black_tready;
  reg m_exc_tready;
  reg psel;
  reg penable;
  reg pwrite;
  reg [AL_APB_ADDR_W-1:0] paddr;
  reg [AL_APB_DATA_W-1:0] pwdata;
  reg [AL_APB_DATA_W/8-1:0] pstrb;

  // Outputs
  wire s_red_tready;
  wire [AL_DATA_W-1:0] m_red_tdata;
  wire [AL_KEEP_W-1:0] m_red_tkeep;
  wire m_red_tlast;
  wire m_red_tvalid;
  wire [AL_SA_W-1:0] m_red_tuser;
  wire s_black_tready;
  wire [AL_DATA_W-1:0] m_black_tdata;
  wire [AL_KEEP_W-1:0] m_black_tkeep;
  wire m_black_tlast;
  wire m_black_tvalid;
  wire m_black_tuser;
  wire [AL_DATA_W-1:0] m_exc_tdata;
  wire [AL_KEEP_W-1:0] m_exc_tkeep;
  wire m_exc_tlast;
  wire m_exc_tvalid;
  wire [AL_APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // Recorded line
  reg [63:0] rec_cycle;
  reg rec_rst_n;
  reg [AL_DATA_W-1:0] rec_s_red_tdata;
  reg [AL_KEEP_W-1:0] rec_s_red_tkeep;
  reg rec_s_red_tlast;
  reg rec_s_red_tvalid;
  reg [AL_SA_W-1:0] rec_s_red_tuser;
  reg rec_m_red_tready;
  reg [AL_DATA_W-1:0] rec_s_black_tdata;
  reg [AL_KEEP_W-1:0] rec_s_black_tkeep;
  reg rec_s_black_tlast;
  reg rec_s_black_tvalid;
  reg rec_m_black_tready;
  reg rec_m_exc_tready;
  reg rec_psel;
  reg rec_penable;
  reg rec_pwrite;
  reg [AL_APB_ADDR_W-1:0] rec_paddr;
  reg [AL_APB_DATA_W-1:0] rec_pwdata;
  reg [AL_APB_DATA_W/8-1:0] rec_pstrb;
  reg rec_s_red_tready;
  reg [AL_DATA_W-1:0] rec_m_red_tdata;
  reg [AL_KEEP_W-1:0] rec_m_red_tkeep;
  reg rec_m_red_tlast;
  reg rec_m_red_tvalid;
  reg [AL_SA_W-1:0] rec_m_red_tuser;
  reg rec_s_black_tready;
  reg [AL_DATA_W-1:0] rec_m_black_tdata;
  reg [AL_KEEP_W-1:0] rec_m_black_tkeep;
  reg rec_m_black_tlast;
  reg rec_m_black_tvalid;
  reg rec_m_black_tuser;
  reg [AL_DATA_W-1:0] rec_m_exc_tdata;
  reg [AL_KEEP_W-1:0] rec_m_exc_tkeep;
  reg rec_m_exc_tlast;
  reg rec_m_exc_tvalid;
  reg [AL_APB_DATA_W-1:0] rec_prdata;
  reg rec_pready;
  reg rec_pslverr;
  reg rec_irq;

  `AL_REPLAY_DUT u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_red_tdata   (s_red_tdata),
      .s_red_tkeep   (s_red_tkeep),
      .s_red_tlast   (s_red_tlast),
      .s_red_tvalid  (s_red_tvalid),
      .s_red_tuser   (s_red_tuser),
      .s_red_tready  (s_red_tready),
      .m_red_tdata   (m_red_tdata),
      .m_red_tkeep   (m_red_tkeep),
      .m_red_tlast   (m_red_tlast),
      .m_red_tvalid  (m_red_tvalid),
      .m_red_tuser   (m_red_tuser),
      .m_red_tready  (m_red_tready),
      .s_black_tdata (s_black_tdata),
      .s_black_tkeep (s_black_tkeep),
      .s_black_tlast (s_black_tlast),
      .s_black_tvalid(s_black_tvalid),
      .s_black_tready(s_black_tready),
      .m_black_tdata (m_black_tdata),
      .m_black_tkeep (m_black_tkeep),
      .m_black_tlast (m_black_tlast),
      .m_black_tvalid(m_black_tvalid),
      .m_black_tuser (m_black_tuser),
      .m_black_tready(m_black_tready),
      .m_exc_tdata   (m_exc_tdata),
      .m_exc_tkeep   (m_exc_tkeep),
      .m_exc_tlast   (m_exc_tlast),
      .m_exc_tvalid  (m_exc_tvalid),
      .m_exc_tready  (m_exc_tready),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  // Options
  reg [8*512-1:0] vectors_path;
  reg [8*512-1:0] vcd_path;
  reg [8*64-1:0] vcd_unit;
  integer vcd_from;
  integer vcd_to;
  integer max_cycles;
  integer progress;
  reg [8*8-1:0] x_data;
  reg x_reset;
  reg x_idle;

  integer fd;
  integer fields;
  integer cycle;
  integer errors;
  reg [8*1024-1:0] line;
  reg dumping;

  // Byte mask of a keep vector
  function [AL_DATA_W-1:0] keep_mask;
    input [AL_KEEP_W-1:0] keep;
    integer i;
    begin
      for (i = 0; i < AL_DATA_W; i = i + 1) keep_mask[i] = keep[i/8];
    end
  endfunction

  task compare;
    input [8*16-1:0] port;
    input [63:0] expected;
    input [63:0] seen;
    input [63:0] mask;
    begin
      if ((seen & mask) !== (expected & mask)) begin
        errors = errors + 1;
        if (errors <= ERRORS_SHOWN) begin
          if (^(seen & mask) === 1'bx) begin
            $display("replay: cycle %0d %0s expected %0h, seen %0h (unknown)", cycle, port,
                     expected & mask, seen & mask);
          end else begin
            $display("replay: cycle %0d %0s expected %0h, seen %0h", cycle, port, expected & mask,
                     seen & mask);
          end
        end
      end
    end
  endtask

  // Control outputs in every cycle, data where its valid says it counts
  task check_outputs;
    reg [63:0] all;
    reg [63:0] red;
    reg [63:0] black;
    reg [63:0] exc;
    reg [63:0] apb_read;
    reg [63:0] red_data;
    reg [63:0] black_data;
    reg [63:0] exc_data;
    begin
      all = {64{1'b1}};
      red = {64{rec_m_red_tvalid}};
      black = {64{rec_m_black_tvalid}};
      exc = {64{rec_m_exc_tvalid}};
      apb_read = {64{rec_psel & rec_penable & rec_pready & ~rec_pwrite}};
      red_data = red & keep_mask(rec_m_red_tkeep);
      black_data = black & keep_mask(rec_m_black_tkeep);
      exc_data = exc & keep_mask(rec_m_exc_tkeep);
      compare("s_red_tready", rec_s_red_tready, s_red_tready, all);
      compare("m_red_tvalid", rec_m_red_tvalid, m_red_tvalid, all);
      compare("s_black_tready", rec_s_black_tready, s_black_tready, all);
      compare("m_black_tvalid", rec_m_black_tvalid, m_black_tvalid, all);
      compare("m_exc_tvalid", rec_m_exc_tvalid, m_exc_tvalid, all);
      compare("pready", rec_pready, pready, all);
      compare("pslverr", rec_pslverr, pslverr, all);
      compare("irq", rec_irq, irq, all);
      compare("m_red_tdata", rec_m_red_tdata, m_red_tdata, red_data);
      compare("m_red_tkeep", rec_m_red_tkeep, m_red_tkeep, red);
      compare("m_red_tlast", rec_m_red_tlast, m_red_tlast, red);
      compare("m_red_tuser", rec_m_red_tuser, m_red_tuser, red);
      compare("m_black_tdata", rec_m_black_tdata, m_black_tdata, black_data);
      compare("m_black_tkeep", rec_m_black_tkeep, m_black_tkeep, black);
      compare("m_black_tlast", rec_m_black_tlast, m_black_tlast, black);
      compare("m_black_tuser", rec_m_black_tuser, m_black_tuser, black);
      compare("m_exc_tdata", rec_m_exc_tdata, m_exc_tdata, exc_data);
      compare("m_exc_tkeep", rec_m_exc_tkeep, m_exc_tkeep, exc);
      compare("m_exc_tlast", rec_m_exc_tlast, m_exc_tlast, exc);
      compare("prdata", rec_prdata, prdata, apb_read);
    end
  endtask

  // Data inputs are unknown in reset (+x_data=reset, the default), whenever their
  // valid is low (+x_data=idle) or never (+x_data=none), so that with the first two
  // no control output can follow them
  task drive_inputs;
    reg red_x;
    reg black_x;
    reg apb_x;
    begin
      red_x = (x_reset && !rec_rst_n) || (x_idle && !rec_s_red_tvalid);
      black_x = (x_reset && !rec_rst_n) || (x_idle && !rec_s_black_tvalid);
      apb_x = (x_reset && !rec_rst_n) || (x_idle && !rec_psel);
      rst_n = rec_rst_n;
      s_red_tvalid = rec_s_red_tvalid;
      s_red_tdata = red_x ? {AL_DATA_W{1'bx}} : rec_s_red_tdata;
      s_red_tkeep = red_x ? {AL_KEEP_W{1'bx}} : rec_s_red_tkeep;
      s_red_tlast = red_x ? 1'bx : rec_s_red_tlast;
      s_red_tuser = red_x ? {AL_SA_W{1'bx}} : rec_s_red_tuser;
      m_red_tready = rec_m_red_tready;
      s_black_tvalid = rec_s_black_tvalid;
      s_black_tdata = black_x ? {AL_DATA_W{1'bx}} : rec_s_black_tdata;
      s_black_tkeep = black_x ? {AL_KEEP_W{1'bx}} : rec_s_black_tkeep;
      s_black_tlast = black_x ? 1'bx : rec_s_black_tlast;
      m_black_tready = rec_m_black_tready;
      m_exc_tready = rec_m_exc_tready;
      psel = rec_psel;
      penable = rec_penable;
      pwrite = apb_x ? 1'bx : rec_pwrite;
      paddr = apb_x ? {AL_APB_ADDR_W{1'bx}} : rec_paddr;
      pwdata = apb_x ? {AL_APB_DATA_W{1'bx}} : rec_pwdata;
      pstrb = apb_x ? {AL_APB_DATA_W / 8{1'bx}} : rec_pstrb;
    end
  endtask

  // One line of the recording, setting fields to the count read or to -1 at the end
  task read_line;
    begin
      fields = $fscanf(
          fd,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rec_cycle,
          rec_rst_n,
          rec_s_red_tdata,
          rec_s_red_tkeep,
          rec_s_red_tlast,
          rec_s_red_tvalid,
          rec_s_red_tuser,
          rec_m_red_tready,
          rec_s_black_tdata,
          rec_s_black_tkeep,
          rec_s_black_tlast,
          rec_s_black_tvalid,
          rec_m_black_tready,
          rec_m_exc_tready,
          rec_psel,
          rec_penable,
          rec_pwrite,
          rec_paddr,
          rec_pwdata,
          rec_pstrb,
          rec_s_red_tready,
          rec_m_red_tdata,
          rec_m_red_tkeep,
          rec_m_red_tlast,
          rec_m_red_tvalid,
          rec_m_red_tuser,
          rec_s_black_tready,
          rec_m_black_tdata,
          rec_m_black_tkeep,
          rec_m_black_tlast,
          rec_m_black_tvalid,
          rec_m_black_tuser,
          rec_m_exc_tdata,
          rec_m_exc_tkeep,
          rec_m_exc_tlast,
          rec_m_exc_tvalid,
          rec_prdata,
          rec_pready,
          rec_pslverr,
          rec_irq
      );
    end
  endtask

  task start_dump;
    begin
      $dumpfile(vcd_path);
`ifdef AL_REPLAY_DUMP
      `include "replay_dump.vh"
`else
      $dumpvars(0, u_dut);
`endif
      dumping = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vectors_path)) $fatal(1, "replay: no +vectors=<file>");
    if (!$value$plusargs("vcd=%s", vcd_path)) vcd_path = 0;
    if (!$value$plusargs("vcd_unit=%s", vcd_unit)) vcd_unit = 0;
    if (!$value$plusargs("vcd_from=%d", vcd_from)) vcd_from = 0;
    if (!$value$plusargs("vcd_to=%d", vcd_to)) vcd_to = -1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    if (!$value$plusargs("progress=%d", progress)) progress = 0;
    if (!$value$plusargs("x_data=%s", x_data)) x_data = "reset";
    if (x_data != "reset" && x_data != "idle" && x_data != "none") begin
      $fatal(1, "replay: +x_data=%0s is not reset, idle or none", x_data);
    end
    x_reset = x_data != "none";
    x_idle = x_data == "idle";
    fd = $fopen(vectors_path, "r");
    if (fd == 0) $fatal(1, "replay: cannot read %0s", vectors_path);
    line = 0;
    if ($fgets(line, fd) == 0 || line != HEADER) begin
      $fatal(1, "replay: %0s does not start with the expected port header", vectors_path);
    end

    clk = 1'b0;
    cycle = 0;
    errors = 0;
    dumping = 1'b0;
    read_line;
    while (fields > 0) begin
      if (fields != FIELDS || rec_cycle != cycle) begin
        $display("FAIL replay: line of cycle %0d unparsed (%0d fields, cycle field %0d)", cycle,
                 fields, rec_cycle);
        $fatal(1);
      end
      if (cycle >= max_cycles) begin
        $display("FAIL replay: watchdog, more than %0d cycles", max_cycles);
        $fatal(1);
      end
      if (progress > 0 && cycle % progress == 0) begin
        $display("progress: cycle %0d, %0d mismatches", cycle, errors);
        $fflush;
      end
      if (vcd_path != 0 && cycle == vcd_from) start_dump;
      if (vcd_path != 0 && cycle == vcd_to) begin
        $dumpflush;
        $display("replay: VCD window ends, replay stops at cycle %0d", cycle);
        fields = 0;
      end else begin
        #(DRIVE_AT) drive_inputs;
        #(SAMPLE_AT - DRIVE_AT);
        // The first cycle of reset may still show unknowns
        if (cycle > 0) check_outputs;
        #(PERIOD / 2 - SAMPLE_AT) clk = 1'b1;
        #(PERIOD / 2) clk = 1'b0;
        cycle = cycle + 1;
        read_line;
      end
    end
    $fclose(fd);

    if (cycle == 0) begin
      $display("FAIL replay: no cycles in %0s", vectors_path);
      $fatal(1);
    end
    if (vcd_path != 0 && !dumping) begin
      $display("FAIL replay: VCD window from cycle %0d never reached", vcd_from);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL replay: %0d output mismatches in %0d cycles", errors, cycle);
      $fatal(1);
    end
    $display("PASS replay: %0d cycles, every output as recorded", cycle);
    $finish;
  end

endmodule
