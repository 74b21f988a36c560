// =============================================================================
// sch_mux_tb_pkg.sv : mux testbench geometry, stimulus and reference
// =============================================================================

package sch_mux_tb_pkg;

  // ---------------------------------------------------------------------------
  // Format figures, taken from the slice format text
  // ---------------------------------------------------------------------------
  localparam int SlotBits = 48;
  localparam int HeaderMax = 20;
  localparam int HeaderMin = 2;
  localparam int RiceCap = 8;
  localparam int GroupWidth = 88;
  localparam int BeatBytes = 16;

  function automatic int group_max(int depth);
    return 4 * (RiceCap + depth + 4);
  endfunction

  function automatic int tail_reserve(int depth);
    return (HeaderMax + 47) + 3 * (group_max(depth) + 47) + 47;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame geometry
  // ---------------------------------------------------------------------------
  class geometry;
    int depth;
    int bpp;
    int slice_w;
    int slice_h;
    int frame_w;
    int frame_h;
    int spr;
    int last_w;
    int sr;
    int budget;
    int slice_bytes;
    int slice_beats;
    int slots;
    int tail;
    int group_limit;

    function new(int depth, int bpp, int slice_w, int slice_h, int frame_w, int frame_h);
      this.depth = depth;
      this.bpp = bpp;
      this.slice_w = slice_w;
      this.slice_h = slice_h;
      this.frame_w = frame_w;
      this.frame_h = frame_h;
      spr = (frame_w + slice_w - 1) / slice_w;
      last_w = frame_w - (spr - 1) * slice_w;
      sr = frame_h / slice_h;
      budget = slice_w * slice_h * bpp;
      slice_bytes = BeatBytes * ((budget + 127) / 128);
      slice_beats = slice_bytes / BeatBytes;
      slots = budget / SlotBits;
      tail = tail_reserve(depth);
      group_limit = group_max(depth);
    endfunction

    function int width_of(int col);
      return (col == spr - 1) ? last_w : slice_w;
    endfunction

    function int blocks_across(int col);
      return width_of(col) / 8;
    endfunction

    function int blocks_of(int col);
      return blocks_across(col) * (slice_h / 2);
    endfunction

    function int slices();
      return spr * sr;
    endfunction

    function string describe();
      return $sformatf(
          "%0d-bit %0d bpp, slice %0dx%0d, frame %0dx%0d (%0d x %0d slices, last %0d wide), B %0d",
          depth,
          bpp,
          slice_w,
          slice_h,
          frame_w,
          frame_h,
          spr,
          sr,
          last_w,
          budget
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Chunks of one block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0]                      hdr_len;
    logic [HeaderMax-1:0]            hdr;
    logic [3:0][2:0][6:0]            len;
    logic [3:0][2:0][GroupWidth-1:0] data;
  } block_t;

  typedef enum int {
    ProfileTypical,
    ProfileMax,
    ProfileLong,
    ProfileSparse,
    ProfileSkewed,
    ProfileUniform,
    ProfileChroma,
    ProfileChromaShort,
    ProfileChromaMinHeader,
    ProfileCount
  } profile_e;

  // Relative weights of the block profiles of one slice
  class mixture;
    int weight[ProfileCount];
    real spend;  // share of the average block budget a typical block aims at

    function new();
      foreach (weight[p]) weight[p] = 1;
      spend = 1.0;
    endfunction

    function profile_e pick();
      int total = 0;
      int roll;
      foreach (weight[p]) total += weight[p];
      roll = $urandom_range(total - 1);
      foreach (weight[p]) begin
        if (roll < weight[p]) return profile_e'(p);
        roll -= weight[p];
      end
      return ProfileTypical;
    endfunction
  endclass

  class bit_stream;
    bit bits[$];

    function void append(logic [GroupWidth-1:0] value, int count);
      for (int b = 0; b < count; b++) bits.push_back(value[b]);
    endfunction

    function bit at(int position);
      return (position < bits.size()) ? bits[position] : 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One slice: its blocks and the image the format gives for them
  // ---------------------------------------------------------------------------
  class slice_plan;
    block_t blocks[];
    byte unsigned expected[];
    int coded_bits;
    int slots_used;

    function int min_int(int a, int b);
      return (a < b) ? a : b;
    endfunction

    // Chunk lengths follow the profile, then shrink until the block fits.
    function void plan(geometry geo, int count, mixture mix, int excess);
      int allowance = geo.budget - geo.tail + excess;
      blocks = new[count];
      coded_bits = 0;
      for (int n = 0; n < count; n++) begin
        int room = allowance - coded_bits - HeaderMin * (count - n - 1);
        int lengths[13];
        int total;
        profile_e profile = mix.pick();
        lengths[0] = $urandom_range(HeaderMax, HeaderMin);
        for (int k = 1; k < 13; k++) lengths[k] = 0;
        case (profile)
          ProfileMax: begin
            lengths[0] = HeaderMax;
            for (int k = 1; k < 13; k++) lengths[k] = geo.group_limit;
          end
          ProfileLong: begin
            for (int k = 1; k < 13; k++) lengths[k] = $urandom_range(geo.group_limit, SlotBits + 1);
          end
          ProfileSparse: begin
            for (int k = 1; k < 4; k++) lengths[k] = $urandom_range(2 * (geo.depth + 1), 0);
          end
          ProfileSkewed: begin
            for (int g = 0; g < 4; g++) begin
              lengths[1+3*g] = $urandom_range(geo.group_limit, 30);
              lengths[2+3*g] = $urandom_range(6, 0);
              lengths[3+3*g] = $urandom_range(6, 0);
            end
          end
          ProfileUniform: begin
            for (int k = 1; k < 13; k++) lengths[k] = $urandom_range(geo.group_limit, 0);
          end
          ProfileChroma, ProfileChromaShort, ProfileChromaMinHeader: begin
            if (profile == ProfileChroma) lengths[0] = HeaderMax;
            if (profile == ProfileChromaMinHeader) lengths[0] = HeaderMin;
            for (int g = 0; g < 4; g++) begin
              lengths[1+3*g] = $urandom_range(16, 8);
              lengths[2+3*g] = geo.group_limit;
              lengths[3+3*g] = $urandom_range(16, 8);
            end
          end
          default: begin
            int average = (allowance - coded_bits) / (count - n);
            int target = int'(real'(average) * mix.spend * (0.2 + 1.6 * real'($urandom_range(
                1000
            )) / 1000.0));
            int weights[12];
            int weight_sum = 0;
            target = target - lengths[0];
            foreach (weights[k]) begin
              weights[k] = $urandom_range(100, 1);
              weight_sum += weights[k];
            end
            foreach (weights[k]) begin
              if (target > 0) begin
                lengths[k+1] = min_int(geo.group_limit, target * weights[k] / weight_sum);
              end
            end
          end
        endcase
        total = 0;
        foreach (lengths[k]) total += lengths[k];
        while (total > room) begin
          int widest = 1;
          int excess = total - room;
          for (int k = 2; k < 13; k++) if (lengths[k] > lengths[widest]) widest = k;
          if (lengths[widest] > 0) begin
            int cut = min_int(excess, lengths[widest]);
            lengths[widest] -= cut;
            total -= cut;
          end else begin
            int cut = min_int(excess, lengths[0] - HeaderMin);
            lengths[0] -= cut;
            total -= cut;
          end
        end
        blocks[n].hdr_len = 5'(lengths[0]);
        blocks[n].hdr = HeaderMax'({$urandom(), $urandom()});
        for (int g = 0; g < 4; g++) begin
          for (int c = 0; c < 3; c++) begin
            blocks[n].len[g][c]  = 7'(lengths[1+3*g+c]);
            // bits above the length are garbage on purpose
            blocks[n].data[g][c] = GroupWidth'({$urandom(), $urandom(), $urandom()});
          end
        end
        coded_bits += total;
      end
    endfunction

    // Substream multiplexing as the slice format describes it: model, slot
    // words, zero tail. Returns 0 when a substream ran short of bits.
    function bit reference(geometry geo);
      bit_stream stream[4];
      int fill[4];
      int taken[4];
      int limit[4];
      int owner[];
      int word[];
      int next_slot = 0;
      bit short_of_bits = 1'b0;

      foreach (stream[s]) begin
        stream[s] = new();
        fill[s]   = 0;
        taken[s]  = 0;
      end
      limit[0] = HeaderMax;
      for (int s = 1; s < 4; s++) limit[s] = geo.group_limit;
      owner = new[geo.slots];
      word  = new[geo.slots];

      foreach (blocks[n]) begin
        stream[0].append(GroupWidth'(blocks[n].hdr), int'(blocks[n].hdr_len));
        for (int g = 0; g < 4; g++) begin
          for (int c = 0; c < 3; c++)
          stream[c+1].append(blocks[n].data[g][c], int'(blocks[n].len[g][c]));
        end
      end

      foreach (blocks[n]) begin
        for (int g = 0; g < 4; g++) begin
          for (int s = (g == 0) ? 0 : 1; s < 4; s++) begin
            while (fill[s] < limit[s] && next_slot < geo.slots) begin
              owner[next_slot] = s;
              word[next_slot]  = taken[s];
              taken[s]++;
              next_slot++;
              fill[s] += SlotBits;
            end
          end
          for (int s = (g == 0) ? 0 : 1; s < 4; s++) begin
            int used = (s == 0) ? int'(blocks[n].hdr_len) : int'(blocks[n].len[g][s-1]);
            if (used > fill[s]) short_of_bits = 1'b1;
            fill[s] -= used;
          end
        end
      end

      slots_used = next_slot;
      expected   = new[geo.slice_bytes];
      foreach (expected[b]) expected[b] = 8'h00;
      for (int i = 0; i < next_slot; i++) begin
        for (int j = 0; j < SlotBits; j++) begin
          if (stream[owner[i]].at(SlotBits * word[i] + j)) begin
            expected[6*i+j/8] |= 8'(1 << (j % 8));
          end
        end
      end
      return !short_of_bits;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Frame memory of one slice region
  // ---------------------------------------------------------------------------
  class region;
    byte unsigned bytes[];
    bit written[];

    function new(int size);
      bytes   = new[size];
      written = new[size];
      foreach (bytes[b]) bytes[b] = 8'($urandom());
    endfunction

    function void restart();
      foreach (written[b]) written[b] = 1'b0;
    endfunction

    function int missing();
      int count = 0;
      foreach (written[b]) if (!written[b]) count++;
      return count;
    endfunction
  endclass

endpackage
