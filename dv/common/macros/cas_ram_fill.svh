// ============================================================================
// cas_ram_fill.svh : power-up contents of a macro model's array
// ============================================================================
// The array is mem, of up to 256 bits a word. The words follow from the
// plusarg ram_fill_seed (1 when it is absent) and the instance name, so that
// each macro holds other words and a seed gives the same contents again.
  localparam int FILL_W = $bits(mem[0]);
  localparam int FILL_CHUNKS = (FILL_W + 31) / 32;

  initial begin
    int unsigned  state;
    string        path;
    logic [255:0] fill;
    if (!$value$plusargs("ram_fill_seed=%d", state)) state = 1;
    path = $sformatf("%m");
    for (int index = 0; index < path.len(); index++) state = state * 32'd31 + 32'(path[index]);
    if (state == 0) state = 1;

    foreach (mem[row]) begin
      fill = '0;
      for (int chunk = 0; chunk < FILL_CHUNKS; chunk++) begin
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        fill[32*chunk+:32] = state;
      end
      mem[row] = fill[FILL_W-1:0];
    end
  end
