// =============================================================================
// sch_tb_cases.cpp : stimulus of the write-load, wide-level and rate tests
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>

#include "../../tb/sch_tb.h"

namespace tb {
namespace {

// Mapped values above this do not fit the Wm = 14 bits of a 10-bit level.
constexpr int kWideValue = (1 << 14) - 1;

// Escape prefix and value width of the Golomb-Rice code at 10 bits
constexpr int kQcap = 8;
constexpr int kValueBits = 14;

struct Stream {
  std::vector<uint8_t>& mem;
  size_t base;
  int data_bytes;

  bool set(int byte, int bit, int value) {
    if (byte < 0 || byte >= data_bytes) return false;
    uint8_t& target = mem[base + size_t(byte)];
    target = uint8_t((target & ~(1u << bit)) | (unsigned(value & 1) << bit));
    return true;
  }
};

// Blocks of one slice in block order
std::vector<BlockInfo> slice_blocks(const std::vector<BlockInfo>& blocks, int slice) {
  std::vector<BlockInfo> own;
  for (const BlockInfo& info : blocks)
    if (info.slice == slice) own.push_back(info);
  std::sort(own.begin(), own.end(),
            [](const BlockInfo& a, const BlockInfo& b) { return a.n < b.n; });
  return own;
}

// Writes bits at a position of one substream of a slice, through the slots
// the slot model gives that substream. Nothing is written unless every bit
// lands in a data byte of an assigned slot.
bool write_substream(const SchConfig& cfg, const SchSlotTrace& slots, Stream& stream, int owner,
                     int position, const std::vector<int>& bits) {
  std::map<int, int> slot_of_word;
  for (size_t slot = 0; slot < slots.owner.size() && int(slot) < sch_ns(cfg); ++slot)
    if (slots.owner[slot] == owner) slot_of_word[slots.word[slot]] = int(slot);
  std::vector<std::pair<int, int>> places;
  for (size_t index = 0; index < bits.size(); ++index) {
    const int at = position + int(index);
    auto found = slot_of_word.find(at / 48);
    if (position < 0 || found == slot_of_word.end()) return false;
    const int byte = 6 * found->second + at % 48 / 8;
    if (byte >= stream.data_bytes) return false;
    places.emplace_back(byte, at % 8);
  }
  for (size_t index = 0; index < bits.size(); ++index)
    stream.set(places[index].first, places[index].second, bits[index]);
  return true;
}

// Position of group g of block n in its component's substream
int group_position(const std::vector<BlockInfo>& own, int n, int component, int group) {
  int position = 0;
  for (const BlockInfo& info : own) {
    for (int step = 0; step < 4; ++step) {
      if (info.n == n && step == group) return position;
      position += info.group_bits[component][step];
    }
  }
  return -1;
}

void append_code(std::vector<int>& bits, int ones, int value, int width) {
  for (int index = 0; index < ones; ++index) bits.push_back(1);
  if (ones < kQcap) bits.push_back(0);
  for (int index = 0; index < width; ++index) bits.push_back(value >> index & 1);
}

// The model's parse of memory, with the blocks and trace entries of one slice
struct Parse {
  std::vector<BlockInfo> own;
  std::vector<SchDecTrace> trace;
};

Parse parse_slice(const SchConfig& cfg, const std::vector<uint8_t>& mem, int slice) {
  std::vector<uint32_t> rgb;
  std::vector<BlockInfo> blocks;
  std::vector<SchDecTrace> trace;
  bool overrun = false;
  sch_decode_trace(cfg, mem, rgb, &blocks, &trace, &overrun);
  Parse parse;
  parse.own = slice_blocks(blocks, slice);
  parse.trace.resize(parse.own.size());
  for (const SchDecTrace& entry : trace)
    if (entry.slice == slice && entry.n >= 0 && entry.n < int(parse.trace.size()))
      parse.trace[size_t(entry.n)] = entry;
  return parse;
}

bool adaptive(int mode) {
  return mode == SCH_MODE_TRANSFORM || mode == SCH_MODE_DPCM || mode == SCH_MODE_BP;
}

struct WideCount {
  int blocks = 0;
  int levels = 0;
  int k12 = 0;
  int k13 = 0;
  std::string first;
};

// Blocks of the model's parse that read a level wider than 14 bits with k of
// 12 or 13
WideCount count_wide(const SchConfig& cfg, const std::vector<uint8_t>& mem) {
  std::vector<uint32_t> rgb;
  std::vector<BlockInfo> blocks;
  std::vector<SchDecTrace> trace;
  bool overrun = false;
  sch_decode_trace(cfg, mem, rgb, &blocks, &trace, &overrun);
  WideCount count;
  for (const SchDecTrace& block : trace) {
    if (!adaptive(block.mode)) continue;
    bool wide = false;
    for (int component = 0; component < 3; ++component)
      for (int index = 0; index < 16; ++index) {
        const int k = block.k_in[component][index / 4];
        if (k < 12 || block.levels[component][index] <= kWideValue) continue;
        wide = true;
        if (count.levels++ == 0)
          count.first = "slice " + std::to_string(block.slice) + " block " +
                        std::to_string(block.n) + " component " + std::to_string(component) +
                        " value " + std::to_string(index) + ": k " + std::to_string(k) +
                        ", mapped value " + std::to_string(block.levels[component][index]);
        if (k == 12) ++count.k12;
        else ++count.k13;
      }
    if (wide) ++count.blocks;
  }
  return count;
}

}  // namespace
}  // namespace tb

using namespace tb;

// =============================================================================
// Write load
// =============================================================================

// Encodes an image with the model as tb_src_frame does and counts the blocks
// coded in transform, DPCM or block prediction at 7/8 of the cost cap of
// their QPrc or more. The longest run of blocks of three write beats or more
// and the slices without a block near the cap are noted.
extern "C" int tb_cap_blocks(const char* spec, int seed) {
  SchConfig cfg = working_config();
  cfg.mode_mask = mode_mask();
  const Image image = make_image(spec, window_width(cfg), window_height(cfg), cfg.depth,
                                 uint64_t(seed));
  std::vector<uint8_t> mem;
  std::vector<BlockInfo> blocks;
  sch_encode(cfg, image.pixels, mem, &blocks);
  std::sort(blocks.begin(), blocks.end(), [](const BlockInfo& a, const BlockInfo& b) {
    return a.slice < b.slice || (a.slice == b.slice && a.n < b.n);
  });

  int near = 0;
  int heavy = 0;
  int run = 0;
  int longest = 0;
  int largest = 0;
  int slices_without = 0;
  int slice = -1;
  bool slice_near = true;
  for (const BlockInfo& info : blocks) {
    if (info.slice != slice) {
      if (!slice_near) ++slices_without;
      slice = info.slice;
      slice_near = false;
      run = 0;
    }
    largest = std::max(largest, info.bits);
    if (adaptive(info.mode) && 8 * info.bits >= 7 * sch_cost_cap(cfg, info.qp_rc)) {
      ++near;
      slice_near = true;
    }
    if (info.bits >= 3 * 128) {
      ++heavy;
      longest = std::max(longest, ++run);
    } else {
      run = 0;
    }
  }
  if (!slice_near) ++slices_without;
  note("%s: %d of %zu blocks at 7/8 of the cost cap or more, %d of 384 bits or more, the "
       "longest run %d blocks, the largest block %d bits, %d slices without a block near the cap",
       spec, near, blocks.size(), heavy, longest, largest, slices_without);
  return near;
}

// =============================================================================
// Wide levels
// =============================================================================

// Aims corruption of the component slots of the working configuration's
// frame in memory at levels wider than 14 bits. For each of amount target
// blocks in transform or DPCM with a block below in its slice, one group of
// one component is overwritten with escape codes of the largest value, so the
// block column's k becomes 13 (12 for every second target). The model's parse
// of the changed memory then gives the group of the block below, which is
// overwritten with codes of quotient 2 to 7 at that k. Returns the blocks
// whose parse reads a level wider than 14 bits with k of 12 or 13.
extern "C" int tb_mem_corrupt_wide(int amount, int seed) {
  const SchConfig cfg = working_config();
  const int spr = sch_spr(cfg);
  const int slices = spr * sch_sr(cfg);
  const size_t slice_bytes = size_t(sch_slice_bytes(cfg));
  const int data_bytes = sch_budget(cfg) / 8;
  const size_t size = size_t(slices) * slice_bytes;
  if (cfg.depth != 10) {
    fail("wide levels need 10-bit samples, the working format has %d", cfg.depth);
    return 0;
  }
  std::vector<uint8_t> mem = memory().snapshot(cfg.fm_base, size);
  Random random(uint64_t(seed) ^ 0x5EEDull);

  int targets = 0;
  for (int attempt = 0; attempt < 40 * amount && targets < amount; ++attempt) {
    const int slice = random.below(slices);
    const int row_blocks = sch_slice_width(cfg, slice % spr) / 8;
    const Parse before = parse_slice(cfg, mem, slice);
    if (int(before.own.size()) <= row_blocks) continue;

    // Target block in transform or DPCM, with a block below it
    const int n = random.below(int(before.own.size()) - row_blocks);
    const int mode = before.own[size_t(n)].mode;
    if (mode != SCH_MODE_TRANSFORM && mode != SCH_MODE_DPCM) continue;
    const int component = random.below(3);
    const int group = random.below(4);
    const int k_target = targets % 2 ? 12 : 13;
    const int k_in = before.trace[size_t(n)].k_in[component][group];

    // Four escapes of the largest value leave k 13 in the column. One escape
    // beside three zeros leaves k 12.
    std::vector<int> bits;
    for (int code = 0; code < 4; ++code)
      if (k_target == 13 || code == 0) append_code(bits, kQcap, kWideValue, kValueBits);
      else append_code(bits, 0, 0, k_in);
    SchSlotTrace slots;
    sch_slot_model(cfg, before.own, &slots);
    Stream stream{mem, size_t(slice) * slice_bytes, data_bytes};
    if (!write_substream(cfg, slots, stream, 1 + component,
                         group_position(before.own, n, component, group), bits))
      continue;
    ++targets;

    // The block below as the changed memory parses, given values of 2^14 or
    // more at the k it reads
    const Parse after = parse_slice(cfg, mem, slice);
    const int below = n + row_blocks;
    if (below >= int(after.own.size()) || !adaptive(after.own[size_t(below)].mode)) continue;
    const int k = after.trace[size_t(below)].k_in[component][group];
    if (k < 12) continue;
    const int least = (kWideValue + 1) >> k;
    bits.clear();
    for (int code = 0; code < 4; ++code)
      append_code(bits, least + random.below(kQcap - least), int(random.next() & ((1u << k) - 1)),
                  k);
    SchSlotTrace slots_after;
    sch_slot_model(cfg, after.own, &slots_after);
    write_substream(cfg, slots_after, stream, 1 + component,
                    group_position(after.own, below, component, group), bits);
  }

  const WideCount count = count_wide(cfg, mem);
  note("%d targets: %d blocks parse %d levels wider than 14 bits, %d with k 12 and %d with k 13, "
       "the first in %s",
       targets, count.blocks, count.levels, count.k12, count.k13,
       count.levels ? count.first.c_str() : "none");
  memory().load(cfg.fm_base, mem);
  return count.blocks;
}

// =============================================================================
// Substream load and slice ends
// =============================================================================

namespace tb {
namespace {

// The model's blocks of an image in the working configuration, by slice and
// in block order
std::vector<std::vector<BlockInfo>> encode_by_slice(const SchConfig& cfg, const char* spec,
                                                    int seed) {
  const Image image = make_image(spec, window_width(cfg), window_height(cfg), cfg.depth,
                                 uint64_t(seed));
  std::vector<uint8_t> mem;
  std::vector<BlockInfo> blocks;
  sch_encode(cfg, image.pixels, mem, &blocks);
  std::vector<std::vector<BlockInfo>> slices(size_t(sch_spr(cfg) * sch_sr(cfg)));
  for (const BlockInfo& info : blocks) slices[size_t(info.slice)].push_back(info);
  for (std::vector<BlockInfo>& own : slices)
    std::sort(own.begin(), own.end(),
              [](const BlockInfo& a, const BlockInfo& b) { return a.n < b.n; });
  return slices;
}

}  // namespace
}  // namespace tb

// Smallest share, in thousandths of the budget B, that one substream (0 H,
// 1 Y, 2 Co, 3 Cg) takes of any slice of one slice column, from the model's
// coding of an image. The bits of every substream in the first such slice
// are noted.
extern "C" int tb_substream_share(const char* spec, int seed, int column, int substream) {
  SchConfig cfg = working_config();
  cfg.mode_mask = mode_mask();
  const std::vector<std::vector<BlockInfo>> slices = encode_by_slice(cfg, spec, seed);
  const int spr = sch_spr(cfg);
  int least = 1000;
  bool first = true;
  for (size_t slice = size_t(column); slice < slices.size(); slice += size_t(spr)) {
    int64_t bits[4] = {0, 0, 0, 0};
    for (const BlockInfo& info : slices[slice]) {
      bits[0] += info.header_bits;
      for (int component = 0; component < 3; ++component)
        for (int step = 0; step < 4; ++step)
          bits[1 + component] += info.group_bits[component][step];
    }
    least = std::min(least, int(1000 * bits[substream] / sch_budget(cfg)));
    if (first)
      note("%s: slice %zu of %zu blocks codes H %lld, Y %lld, Co %lld and Cg %lld bits of %d",
           spec, slice, slices[slice].size(), (long long)bits[0], (long long)bits[1],
           (long long)bits[2], (long long)bits[3], sch_budget(cfg));
    first = false;
  }
  return least;
}

// Slices whose next slot at slice end is least or more, by the slot model
// over the model's coding of an image
extern "C" int tb_slot_end_count(const char* spec, int seed, int least) {
  SchConfig cfg = working_config();
  cfg.mode_mask = mode_mask();
  const std::vector<std::vector<BlockInfo>> slices = encode_by_slice(cfg, spec, seed);
  int reached = 0;
  int largest = 0;
  for (const std::vector<BlockInfo>& own : slices) {
    SchSlotTrace slots;
    sch_slot_model(cfg, own, &slots);
    largest = std::max(largest, slots.used);
    if (slots.used >= least) ++reached;
  }
  note("%s: %d of %zu slices end at slot %d or later, the latest at %d of %d", spec, reached,
       slices.size(), least, largest, sch_ns(cfg));
  return reached;
}

// =============================================================================
// Decoder rate
// =============================================================================

namespace tb {
namespace {

// R = (sin(fx (x + offset)) cos(fy (y + offset)) + 1) * top / 2, G = R / 2
// and B = top - R, each truncated to an integer and clamped to the depth,
// whose top is 1023 at 10 bits and 255 at 8
Image wave_image(int width, int height, int depth, double fx, double fy, int offset) {
  Image image = blank_image(width, height, depth);
  const int top = (1 << depth) - 1;
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      const double wave = std::sin(fx * (x + offset)) * std::cos(fy * (y + offset));
      const int red = std::min(std::max(int((wave + 1.0) * top / 2.0), 0), top);
      image.at(x, y) = pack_rgb(red, red / 2, top - red);
    }
  return image;
}

// Swing of thousandths of full scale, at least one step
int grey_swing(int top, int swing_milli) {
  return std::max(1, top * std::min(swing_milli, 1000) / 1000);
}

// A sample drawn evenly from mid-grey plus or minus swing
int grey_sample(Random& random, int top, int swing) {
  const int middle = (top + 1) / 2;
  return std::min(std::max(middle - swing + random.below(2 * swing + 1), 0), top);
}

// Every sample drawn evenly from mid-grey plus or minus swing thousandths of
// full scale, so 1000 gives noise over the whole range
Image noise_image(int width, int height, int depth, int swing_milli, uint64_t seed) {
  Image image = blank_image(width, height, depth);
  Random random(seed);
  const int top = (1 << depth) - 1;
  const int swing = grey_swing(top, swing_milli);
  auto sample = [&]() { return grey_sample(random, top, swing); };
  for (uint32_t& pixel : image.pixels) pixel = pack_rgb(sample(), sample(), sample());
  return image;
}

// Block rows alternate between two random 8x2 tiles, each repeated across the
// frame, of samples drawn evenly from mid-grey plus or minus swing_a and
// swing_b thousandths of full scale. Every block of a row then costs the same.
Image tile_pair_image(int width, int height, int depth, int swing_a, int swing_b,
                      uint64_t seed) {
  Image image = blank_image(width, height, depth);
  Random random(seed);
  const int top = (1 << depth) - 1;
  uint32_t tiles[2][16];
  for (int tile = 0; tile < 2; ++tile) {
    const int swing = grey_swing(top, tile ? swing_b : swing_a);
    for (uint32_t& pixel : tiles[tile]) {
      int rgb[3];
      for (int& value : rgb) value = grey_sample(random, top, swing);
      pixel = pack_rgb(rgb[0], rgb[1], rgb[2]);
    }
  }
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) image.at(x, y) = tiles[(y / 2) & 1][8 * (y & 1) + (x & 7)];
  return image;
}

// Notes the read demand of the coded blocks in bytes a clock, for block rows
// 0 and 1 and for the densest runs of 1, 4, 16 and 64 block rows. A block row
// leaves in FRAME_W / 2 clocks at one beat a clock.
void note_row_demand(const SchConfig& cfg, const std::vector<BlockInfo>& blocks) {
  const int spr = sch_spr(cfg);
  const int rows = cfg.frame_h / 2;
  if (rows < 1) return;
  std::vector<double> row_bits(size_t(rows), 0.0);
  for (const BlockInfo& info : blocks) {
    const int per_row = sch_slice_width(cfg, info.slice % spr) / 8;
    const int row = info.slice / spr * (cfg.slice_h / 2) + info.n / per_row;
    if (row < rows) row_bits[size_t(row)] += info.bits;
  }
  const double clocks = cfg.frame_w / 2.0;
  std::string densest;
  for (int span : {1, 4, 16, 64}) {
    if (span > rows) break;
    double sum = 0.0;
    double peak = 0.0;
    for (int row = 0; row < rows; ++row) {
      sum += row_bits[size_t(row)];
      if (row >= span) sum -= row_bits[size_t(row - span)];
      if (row >= span - 1) peak = std::max(peak, sum);
    }
    char text[32];
    std::snprintf(text, sizeof text, "%s%d row%s %.2f", densest.empty() ? "" : ", ", span,
                  span > 1 ? "s" : "", peak / 8.0 / (clocks * span));
    densest += text;
  }
  note("read demand in bytes a clock: block row 0 %.2f, block row 1 %.2f, densest %s",
       row_bits[0] / 8.0 / clocks, rows > 1 ? row_bits[1] / 8.0 / clocks : 0.0, densest.c_str());
}

// Codes the image into frame memory for the working configuration with the
// modes of mask and notes what the blocks cost against the rate's share of
// a block (16 bpp bits). Returns the set of modes used.
int load_rate_image(const SchConfig& working, const Image& image, int mask,
                    const std::string& what) {
  SchConfig cfg = working;
  cfg.partial = false;
  cfg.mode_mask = unsigned(mask);
  std::vector<BlockInfo> blocks;
  const int modes = load_coded(cfg, image, &blocks);
  const int share = 16 * cfg.bpp;
  int64_t bits = 0;
  int largest = 0;
  size_t over = 0;
  for (const BlockInfo& info : blocks) {
    bits += info.bits;
    largest = std::max(largest, info.bits);
    if (info.bits > share) ++over;
  }
  note("%s of %dx%d, QP_INIT %d: %zu blocks coded, modes 0x%02x, %.1f bits a block on average, "
       "the largest %d, %zu above %d",
       what.c_str(), cfg.frame_w, cfg.frame_h, cfg.qp_init, blocks.size(), modes,
       blocks.empty() ? 0.0 : double(bits) / double(blocks.size()), largest, over, share);
  note_row_demand(cfg, blocks);
  return modes;
}

}  // namespace
}  // namespace tb

// Loads the model's coding of the wave image, with the modes of mask and the
// frequencies fx and fy given in thousandths, into frame memory for the
// working configuration, as memory filled by other means. Returns the set of
// modes used.
extern "C" int tb_mem_load_wave(int mask, int fx_milli, int fy_milli, int offset) {
  const SchConfig& cfg = working_config();
  const Image image = wave_image(cfg.frame_w, cfg.frame_h, cfg.depth, fx_milli / 1000.0,
                                 fy_milli / 1000.0, offset);
  return load_rate_image(cfg, image, mask,
                         "wave image (" + std::to_string(fx_milli) + "/1000, " +
                             std::to_string(fy_milli) + "/1000, offset " +
                             std::to_string(offset) + ")");
}

// The same with noise of swing thousandths of full scale around mid-grey
extern "C" int tb_mem_load_noise(int mask, int swing_milli, int seed) {
  const SchConfig& cfg = working_config();
  const Image image = noise_image(cfg.frame_w, cfg.frame_h, cfg.depth, swing_milli, uint64_t(seed));
  return load_rate_image(cfg, image, mask,
                         "noise image (swing " + std::to_string(swing_milli) + "/1000, seed " +
                             std::to_string(seed) + ")");
}

// The same with the tile pair of swings swing_a and swing_b thousandths
extern "C" int tb_mem_load_tile_pair(int mask, int swing_a, int swing_b, int seed) {
  const SchConfig& cfg = working_config();
  const Image image =
      tile_pair_image(cfg.frame_w, cfg.frame_h, cfg.depth, swing_a, swing_b, uint64_t(seed));
  return load_rate_image(cfg, image, mask,
                         "tile pair (swings " + std::to_string(swing_a) + " and " +
                             std::to_string(swing_b) + "/1000, seed " + std::to_string(seed) + ")");
}
