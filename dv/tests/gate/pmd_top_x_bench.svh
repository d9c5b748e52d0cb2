// Reset from X run of a top

  localparam int unsigned IDLE_CYCLES = 200;
  localparam int unsigned AFTER_CYCLES = 8;
  localparam logic [APB_ADDR_W-1:0] STATUS_ADDRESS = 'h00c;
  localparam logic [APB_ADDR_W-1:0] IRQ_ENABLE_ADDRESS = 'h010;

  int unsigned reset_cycles;
  int unsigned cycle = 0;
  int unsigned unknown = 0;
  string       phase = "idle";
  string       trace_file;
  int          trace = 0;

  always #5 clk = ~clk;

  // Report every control output that is not 0 or 1. Each bit is compared with 0
  // and 1, because Icarus gives $isunknown of a bit picked by a computed index as 1.
  task automatic check_outputs();
    if (!rst_n) return;
    for (int index = 0; index < CONTROLS; index++) begin
      if (controls[CONTROLS-1-index] !== 1'b0 && controls[CONTROLS-1-index] !== 1'b1) begin
        $display("reset_x: %s is %b in cycle %0d after reset (%s)", names[index],
                 controls[CONTROLS-1-index], cycle, phase);
        unknown++;
      end
    end
  endtask

  // Sample 3 ns after each falling edge, where the testbench drives its inputs
  always @(negedge clk) begin
    #3;
    if (rst_n) cycle++;
    if (trace != 0) write_trace(trace);
    check_outputs();
  end

  // Drive one APB access, setup then access phase, and return its read data
  task automatic apb_access(input logic write, input logic [APB_ADDR_W-1:0] address,
                            input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] read);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = write;
    paddr  = address;
    pwdata = data;
    pstrb  = write ? '1 : '0;
    @(negedge clk);
    penable = 1'b1;
    #3;
    read = prdata;
    if (pready !== 1'b1 || (^pslverr) === 1'bx) begin
      $display("reset_x: APB %s of %h ended with pready %b, pslverr %b", write ? "write" : "read",
               address, pready, pslverr);
      unknown++;
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  initial begin
    logic [APB_DATA_W-1:0] status;
    logic [APB_DATA_W-1:0] ignored;
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;

    // Leave reset deasserted when no cycles are asked for, to compare how two sets of
    // cell models carry X through a design that was never reset
    if (reset_cycles == 0) rst_n = 1'b1;

    // Write every output in every cycle on request
    if ($value$plusargs("trace=%s", trace_file)) trace = $fopen(trace_file, "w");

    // Dump the nets between the units on request, to trace an unknown output
    if ($test$plusargs("dump")) begin
      $dumpfile("reset_x.vcd");
      $dumpvars(1, u_top);
    end

    // Hold reset from time zero for reset_cycles rising edges
    $display("reset_x: rst_n low for %0d cycles", reset_cycles);
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Idle, then one read and one write
    repeat (IDLE_CYCLES) @(negedge clk);
    $display("reset_x: %0d idle cycles, %0d unknown outputs", IDLE_CYCLES, unknown);
    phase = "APB read";
    apb_access(1'b0, STATUS_ADDRESS, '0, status);
    $display("reset_x: STATUS reads %h", status);
    if ((^status) === 1'bx) begin
      $display("reset_x: STATUS read data has unknown bits");
      unknown++;
    end
    phase = "APB write";
    apb_access(1'b1, IRQ_ENABLE_ADDRESS, 'hf, ignored);
    phase = "after the APB write";
    repeat (AFTER_CYCLES) @(negedge clk);

    if (unknown != 0) begin
      $display("reset_x: FAIL, %0d unknown control values in %0d cycles", unknown, cycle);
      $fatal(1);
    end
    $display("reset_x: PASS, every control output known for %0d cycles after reset", cycle);
    $finish;
  end

