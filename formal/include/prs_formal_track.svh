  // TRACKED POSITIONS
  // The harness declares TRACK_COUNT, TRACK_W and track_keys before this
  // include. Key i sits at bits TRACK_W * i and packs one tracked position
  // with its most significant field first (tile, then row, then group), so
  // that unsigned order is stream order. The keys come from harness inputs
  // held by assumption, because read_slang drops the anyconst attribute.
  reg init_done = 1'b0;
  reg [TRACK_COUNT*TRACK_W-1:0] track_held;
  reg track_ordered;
  integer track_index;

  always @(posedge clk) begin
    init_done  <= 1'b1;
    track_held <= track_keys;
  end

  // Later keys sit strictly after earlier ones.
  always @(*) begin
    track_ordered = 1'b1;
    for (track_index = 1; track_index < TRACK_COUNT; track_index = track_index + 1) begin
      if (track_keys[TRACK_W*track_index+:TRACK_W] <= track_keys[TRACK_W*(track_index-1)+:TRACK_W]) begin
        track_ordered = 1'b0;
      end
    end
  end

  // Reset is held in the first cycle only.
  assume property (@(posedge clk) init_done == rst_n);
  assume property (@(posedge clk) !init_done || (track_keys == track_held));
  assume property (@(posedge clk) track_ordered);
