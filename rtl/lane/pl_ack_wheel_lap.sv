// Ack-deadline wheel bucket laps

module pl_ack_wheel_lap #(
    parameter  int unsigned BUCKET_W = 10,
    parameter  int unsigned DUE_W    = 26,
    localparam int unsigned LAP_W    = DUE_W - BUCKET_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                read_enable,
    input  logic [BUCKET_W-1:0] read_bucket,
    input  logic [   DUE_W-1:0] walk_tick,
    input  logic                walk_loaded,
    input  logic                link,
    input  logic [BUCKET_W-1:0] link_bucket,
    input  logic [   DUE_W-1:0] link_due,
    input  logic                link_head_valid,
    input  logic                load,
    input  logic                load_head_valid,
    output logic                load_pass,
    input  logic                step_pass,
    input  logic [   DUE_W-1:0] step_due,
    input  logic                end_bucket
);

  localparam int unsigned BUCKETS = 2 ** BUCKET_W;

  typedef logic [LAP_W-1:0] lap_t;
  typedef logic [BUCKET_W-1:0] bucket_t;

  // True when lap a is after lap b
  function automatic logic after(lap_t a, lap_t b);
    lap_t difference;
    difference = a - b;
    return difference != '0 && !difference[LAP_W-1];
  endfunction

  function automatic lap_t lap_of(logic [DUE_W-1:0] due);
    return due[DUE_W-1:BUCKET_W];
  endfunction

  lap_t    walk_lap;
  lap_t    link_lap;
  lap_t    step_lap;
  lap_t    bucket_lap;
  logic    link_loaded;
  logic    link_write;
  logic    link_lower;
  logic    running_lower;
  lap_t    running_next;
  logic    running_valid_q;
  lap_t    running_lap_q;
  logic    end_write_q;
  bucket_t end_bucket_q;
  logic    lap_write;
  bucket_t lap_write_bucket;
  lap_t    lap_write_data;

  assign walk_lap = lap_of(walk_tick);
  assign link_lap = lap_of(link_due);
  assign step_lap = lap_of(step_due);

  // Lap RAM, one word per bucket. The sweep leaves it alone, because a word is read
  // only after a link into its emptied bucket has set it.
  pl_ack_wheel_ram #(
      .WIDTH(LAP_W),
      .DEPTH(BUCKETS)
  ) u_lap_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .read_enable (read_enable),
      .read_addr   (read_bucket),
      .read_data   (bucket_lap),
      .write_enable(lap_write),
      .write_addr  (lap_write_bucket),
      .write_data  (lap_write_data),
      .sweep       (1'b0),
      .sweep_row   ('0)
  );

  // Pass a loaded bucket whose lap has not come. A bucket left empty in the load's write
  // stage is never passed, because a restart aimed at it can have it loaded with a lap
  // that no link has set since the last stop.
  assign load_pass = load && load_head_valid && after(bucket_lap, walk_lap);

  // Set the lap of an emptied bucket, lower it otherwise. The link writes the word back
  // when its lap is not earlier, which keeps the compare off the write enable.
  assign link_loaded = walk_loaded && link_bucket == walk_tick[BUCKET_W-1:0];
  assign link_write = link && !link_loaded;
  assign link_lower = !link_head_valid || after(bucket_lap, link_lap);

  // Share the write port with the end, whose write is held one cycle. Nothing is issued
  // in an end's cycle, so no link writes in the next, and the wrapper forwards the word
  // to a read in that cycle.
  assign lap_write = link_write || end_write_q;
  assign lap_write_bucket = end_write_q ? end_bucket_q : link_bucket;
  always_comb begin
    lap_write_data = bucket_lap;
    if (end_write_q) begin
      lap_write_data = running_lap_q;
    end else if (link_lower) begin
      lap_write_data = link_lap;
    end
  end

  // Lower the running lap on a passed step or a link into the loaded bucket
  always_comb begin
    running_lower = 1'b0;
    running_next  = step_lap;
    if (step_pass) begin
      running_lower = !running_valid_q || after(running_lap_q, step_lap);
    end else if (link && link_loaded) begin
      running_lower = !running_valid_q || after(running_lap_q, link_lap);
      running_next  = link_lap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_valid_q <= 1'b0;
      end_write_q     <= 1'b0;
    end else begin
      end_write_q <= end_bucket && !clear && (running_valid_q || (link && link_loaded));
      if (clear || end_write_q || (load && !load_pass)) begin
        running_valid_q <= 1'b0;
      end else if (step_pass || (link && link_loaded)) begin
        running_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (running_lower) begin
      running_lap_q <= running_next;
    end
    if (end_bucket) begin
      end_bucket_q <= walk_tick[BUCKET_W-1:0];
    end
  end

endmodule
