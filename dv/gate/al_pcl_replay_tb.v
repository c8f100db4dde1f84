// Replays a dv/pcl +vectors recording on al_pcl, RTL or netlist, and checks the outputs
`timescale 1ns / 1ps

module al_pcl_replay_tb;

  `include "al_pcl_defs.vh"

  localparam real PERIOD = 12.5;
  localparam real DRIVE_AT = 1.0;
  localparam real SAMPLE_AT = PERIOD / 2 - 0.5;
  localparam FIELDS = 24;
  localparam ERRORS_SHOWN = 20;
  localparam HEADER = {
    "cycle rst_n s_axis_tvalid s_axis_tdata:64 s_axis_tkeep:8 s_axis_tlast s_axis_tuser:9 ",
    "m_axis_tready psel penable pwrite paddr:12 pwdata:32 pstrb:4 | s_axis_tready ",
    "m_axis_tvalid m_axis_tdata:64 m_axis_tkeep:8 m_axis_tlast m_axis_tuser:17 prdata:32 ",
    "pready pslverr irq\n"
  };

  // Inputs
  reg clk;
  reg rst_n;
  reg s_axis_tvalid;
  reg [PCL_DATA_W-1:0] s_axis_tdata;
  reg [PCL_KEEP_W-1:0] s_axis_tkeep;
  reg s_axis_tlast;
  reg [PCL_S_USER_W-1:0] s_axis_tuser;
  reg m_axis_tready;
  reg psel;
  reg penable;
  reg pwrite;
  reg [PCL_APB_ADDR_W-1:0] paddr;
  reg [PCL_APB_DATA_W-1:0] pwdata;
  reg [PCL_APB_DATA_W/8-1:0] pstrb;

  // Outputs
  wire s_axis_tready;
  wire m_axis_tvalid;
  wire [PCL_DATA_W-1:0] m_axis_tdata;
  wire [PCL_KEEP_W-1:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [PCL_M_USER_W-1:0] m_axis_tuser;
  wire [PCL_APB_DATA_W-1:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  // Recorded line
  reg [63:0] rec_cycle;
  reg rec_rst_n;
  reg rec_s_axis_tvalid;
  reg [PCL_DATA_W-1:0] rec_s_axis_tdata;
  reg [PCL_KEEP_W-1:0] rec_s_axis_tkeep;
  reg rec_s_axis_tlast;
  reg [PCL_S_USER_W-1:0] rec_s_axis_tuser;
  reg rec_m_axis_tready;
  reg rec_psel;
  reg rec_penable;
  reg rec_pwrite;
  reg [PCL_APB_ADDR_W-1:0] rec_paddr;
  reg [PCL_APB_DATA_W-1:0] rec_pwdata;
  reg [PCL_APB_DATA_W/8-1:0] rec_pstrb;
  reg rec_s_axis_tready;
  reg rec_m_axis_tvalid;
  reg [PCL_DATA_W-1:0] rec_m_axis_tdata;
  reg [PCL_KEEP_W-1:0] rec_m_axis_tkeep;
  reg rec_m_axis_tlast;
  reg [PCL_M_USER_W-1:0] rec_m_axis_tuser;
  reg [PCL_APB_DATA_W-1:0] rec_prdata;
  reg rec_pready;
  reg rec_pslverr;
  reg rec_irq;

  al_pcl u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // Options
  reg [8*512-1:0] vectors_path;
  reg [8*512-1:0] vcd_path;
  integer vcd_from;
  integer vcd_to;
  integer max_cycles;
  integer progress;

  integer fd;
  integer fields;
  integer cycle;
  integer errors;
  reg [8*1024-1:0] line;
  reg dumping;

  // Byte mask of a keep vector
  function [PCL_DATA_W-1:0] keep_mask;
    input [PCL_KEEP_W-1:0] keep;
    integer i;
    begin
      for (i = 0; i < PCL_DATA_W; i = i + 1) keep_mask[i] = keep[i/8];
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
          $display("replay: cycle %0d %0s expected %0h, seen %0h", cycle, port, expected & mask,
                   seen & mask);
        end
      end
    end
  endtask

  // Control outputs in every cycle, data where its valid says it counts
  task check_outputs;
    reg [63:0] all;
    reg [63:0] beat;
    reg [63:0] apb_read;
    begin
      all = {64{1'b1}};
      beat = {64{rec_m_axis_tvalid}};
      apb_read = {64{rec_psel & rec_penable & rec_pready & ~rec_pwrite}};
      compare("s_axis_tready", rec_s_axis_tready, s_axis_tready, all);
      compare("m_axis_tvalid", rec_m_axis_tvalid, m_axis_tvalid, all);
      compare("pready", rec_pready, pready, all);
      compare("pslverr", rec_pslverr, pslverr, all);
      compare("irq", rec_irq, irq, all);
      compare("m_axis_tdata", rec_m_axis_tdata, m_axis_tdata, beat & keep_mask(rec_m_axis_tkeep));
      compare("m_axis_tkeep", rec_m_axis_tkeep, m_axis_tkeep, beat);
      compare("m_axis_tlast", rec_m_axis_tlast, m_axis_tlast, beat);
      compare("m_axis_tuser", rec_m_axis_tuser, m_axis_tuser, beat);
      compare("prdata", rec_prdata, prdata, apb_read);
    end
  endtask

  task drive_inputs;
    begin
      rst_n = rec_rst_n;
      s_axis_tvalid = rec_s_axis_tvalid;
      s_axis_tdata = rec_s_axis_tdata;
      s_axis_tkeep = rec_s_axis_tkeep;
      s_axis_tlast = rec_s_axis_tlast;
      s_axis_tuser = rec_s_axis_tuser;
      m_axis_tready = rec_m_axis_tready;
      psel = rec_psel;
      penable = rec_penable;
      pwrite = rec_pwrite;
      paddr = rec_paddr;
      pwdata = rec_pwdata;
      pstrb = rec_pstrb;
    end
  endtask

  // One line of the recording, setting fields to the count read or to -1 at the end
  task read_line;
    begin
      fields = $fscanf(
          fd,
          "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rec_cycle,
          rec_rst_n,
          rec_s_axis_tvalid,
          rec_s_axis_tdata,
          rec_s_axis_tkeep,
          rec_s_axis_tlast,
          rec_s_axis_tuser,
          rec_m_axis_tready,
          rec_psel,
          rec_penable,
          rec_pwrite,
          rec_paddr,
          rec_pwdata,
          rec_pstrb,
          rec_s_axis_tready,
          rec_m_axis_tvalid,
          rec_m_axis_tdata,
          rec_m_axis_tkeep,
          rec_m_axis_tlast,
          rec_m_axis_tuser,
          rec_prdata,
          rec_pready,
          rec_pslverr,
          rec_irq
      );
    end
  endtask

  // Nets and cell pins of the netlist, not the cells' insides
  task start_dump;
    begin
      $dumpfile(vcd_path);
      $dumpvars(2, u_dut);
      dumping = 1'b1;
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vectors_path)) $fatal(1, "replay: no +vectors=<file>");
    if (!$value$plusargs("vcd=%s", vcd_path)) vcd_path = 0;
    if (!$value$plusargs("vcd_from=%d", vcd_from)) vcd_from = 0;
    if (!$value$plusargs("vcd_to=%d", vcd_to)) vcd_to = -1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    if (!$value$plusargs("progress=%d", progress)) progress = 0;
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
      if (cycle == vcd_to) begin
        if (dumping) $dumpflush;
        $display("replay: window ends, replay stops at cycle %0d", cycle);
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
    if (vcd_to >= 0 && cycle != vcd_to) begin
      $display("FAIL replay: the recording ends at cycle %0d, before the window end %0d", cycle,
               vcd_to);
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
