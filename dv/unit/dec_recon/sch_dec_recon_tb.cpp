// =============================================================================
// sch_dec_recon_tb.cpp : model frames for the reconstruction testbench
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "../../model/sch_model.h"

namespace {

// -----------------------------------------------------------------------------
// Decoded blocks
// -----------------------------------------------------------------------------

struct RcBlock {
  int slice = 0;
  int n = 0;
  int mode = 0;
  int two = 0;
  int map = 0;
  int offset = 0;  // o + 16
  int qp_rc = 0;
  int block_qp = 0;
  int wide = 0;    // a level does not fit the parsed value width
  int param = 0;   // DPCM predictor or block-prediction offset
  int level[3][16] = {};
  uint32_t recon[16] = {};
};

std::vector<RcBlock> blocks;
bool overrun = false;
bool bp_unsupported = false;

constexpr int kValueBits = 14;

// -----------------------------------------------------------------------------
// Frame content
// -----------------------------------------------------------------------------

uint32_t pack_rgb(int r, int g, int b) {
  return uint32_t(r) | (uint32_t(g) << 10) | (uint32_t(b) << 20);
}

int clamp_sample(int v, int top) { return std::min(std::max(v, 0), top); }

// Folds a ramp back and forth between 0 and top, so gradients never flatten
int fold(int v, int top) {
  const int period = 2 * top;
  v %= period;
  if (v < 0) v += period;
  return v <= top ? v : period - v;
}

// Kinds: 0 mixed, 1 smooth, 2 noise, 3 extremes, 4 flat and two-color,
// 5 texture that moves sideways from one block row to the next
std::vector<uint32_t> make_image(int width, int height, int depth, int kind,
                                 std::mt19937& random) {
  const int top = (1 << depth) - 1;
  std::vector<uint32_t> image(size_t(width) * height);
  std::uniform_int_distribution<int> full(0, top);
  std::uniform_int_distribution<int> small(-3, 3);
  std::uniform_int_distribution<int> tiny(-1, 1);
  // A faint texture codes well in the first block row, which the rows below
  // then find again by block prediction.
  std::uniform_int_distribution<int> faint(0, top / 32);
  std::vector<int> texture(size_t(width) + 64);
  for (int& value : texture) value = top / 3 + faint(random);
  std::uniform_int_distribution<int> pick(0, 99);
  const int phase = full(random);
  const int slope_x = 1 + pick(random) % 5;
  const int slope_y = 1 + pick(random) % 7;
  const int gentle_x = 1 + slope_x % 3;
  const int gentle_y = 1 + slope_y % 4;

  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      int r = 0;
      int g = 0;
      int b = 0;
      switch (kind) {
        case 1:
          r = clamp_sample(fold(phase + gentle_x * x + gentle_y * y, top) + tiny(random), top);
          g = fold(top / 3 + 2 * x + 3 * y, top);
          b = fold(top - x - gentle_x * y, top);
          break;
        case 5: {
          const int shift = ((y / 2) * 5 + phase) % 29;
          r = texture[size_t(x + shift)];
          g = texture[size_t(x + shift + 7)];
          b = top - texture[size_t(x + shift + 3)];
          break;
        }
        case 2:
          r = full(random);
          g = full(random);
          b = full(random);
          break;
        case 3: {
          const int cell = ((x / 3) ^ (y / 2) ^ (x / 17)) & 3;
          r = (cell & 1) ? top : 0;
          g = (cell & 2) ? top : 0;
          b = ((x + y) % 5 == 0) ? top : ((x % 11 < 5) ? 0 : top);
          if (pick(random) < 5) r = full(random);
          break;
        }
        case 4: {
          const int patch = ((x / 8) * 7 + (y / 2) * 3 + phase) % 4;
          const int tone = ((x / 8) * 37 + (y / 4) * 91 + phase) & top;
          r = patch == 0 ? tone : tone / 2;
          g = patch == 1 ? top - tone : tone;
          b = (patch == 2 && (x + y) % 3 == 0) ? top : tone / 3;
          break;
        }
        default: {
          const int region = ((x / 24) + (y / 6) * 3 + phase) % 6;
          const int base = (x * slope_x + y * slope_y + phase) & top;
          switch (region) {
            case 0:
              r = base;
              g = base / 2 + small(random);
              b = top - base;
              break;
            case 1:
              r = full(random);
              g = full(random) / 4;
              b = base;
              break;
            case 2:
              r = (x % 13 < 6) ? top / 5 : top - top / 7;
              g = r;
              b = top / 2;
              break;
            case 3:
              r = (phase + y * 3) & top;
              g = (phase * 3) & top;
              b = (phase * 7) & top;
              break;
            case 4:
              r = clamp_sample(base + 40 * small(random), top);
              g = clamp_sample(top / 2 + 20 * small(random), top);
              b = clamp_sample(base / 3 + small(random), top);
              break;
            default:
              r = ((x / 4 + y) & 1) ? top : 0;
              g = base;
              b = ((x / 2) & 1) ? base : top - base;
              break;
          }
          r = clamp_sample(r, top);
          g = clamp_sample(g, top);
          b = clamp_sample(b, top);
          break;
        }
      }
      image[size_t(y) * width + x] = pack_rgb(r, g, b);
    }
  return image;
}

// Flips bits and overwrites bytes of the slice data
void corrupt(std::vector<uint8_t>& mem, std::mt19937& random) {
  if (mem.empty()) return;
  std::uniform_int_distribution<size_t> where(0, mem.size() - 1);
  std::uniform_int_distribution<int> bit(0, 7);
  std::uniform_int_distribution<int> byte(0, 255);
  const size_t flips = mem.size() / 48 + 1;
  for (size_t i = 0; i < flips; ++i) mem[where(random)] ^= uint8_t(1u << bit(random));
  const size_t bytes = mem.size() / 256 + 1;
  for (size_t i = 0; i < bytes; ++i) mem[where(random)] = uint8_t(byte(random));
}

// -----------------------------------------------------------------------------
// Coding order
// -----------------------------------------------------------------------------

// Blocks in the order the parser hands them on: block rows of the frame in
// raster order, so the segments of one slice row interleave.
void sort_coding_order(const SchConfig& cfg, std::vector<RcBlock>& list) {
  const int spr = sch_spr(cfg);
  auto key = [&](const RcBlock& block) {
    const int col = block.slice % spr;
    const int slice_row = block.slice / spr;
    const int per_row = sch_slice_width(cfg, col) / 8;
    const int row = block.n / per_row;
    const long frame_row = long(slice_row) * (cfg.slice_h / 2) + row;
    const long frame_col = long(col) * (cfg.slice_w / 8) + block.n % per_row;
    return frame_row * 1000 + frame_col;
  };
  std::stable_sort(list.begin(), list.end(), [&](const RcBlock& a, const RcBlock& b) {
    return key(a) < key(b);
  });
}

}  // namespace

// -----------------------------------------------------------------------------
// DPI-C entry points
// -----------------------------------------------------------------------------

extern "C" int rc_frame(int frame_w, int frame_h, int slice_w, int slice_h, int depth10, int bpp,
                        int qp_init, int qp_fixed, int mask, int has_bp, int has_10bit,
                        int content, int seed, int corrupted) {
  SchConfig cfg;
  cfg.frame_w = frame_w;
  cfg.frame_h = frame_h;
  cfg.slice_w = slice_w;
  cfg.slice_h = slice_h;
  cfg.depth = depth10 ? 10 : 8;
  cfg.bpp = bpp;
  cfg.qp_init = qp_init;
  cfg.mode_mask = unsigned(mask);
  cfg.has_bp = has_bp != 0;
  cfg.has_10bit = has_10bit != 0;
  cfg.threads = 1;
  if (qp_fixed >= 0) {
    cfg.qp_init = qp_fixed;
    for (int i = 0; i < 16; ++i) cfg.qp[i] = uint8_t(qp_fixed);
  }
  blocks.clear();
  overrun = false;
  bp_unsupported = false;
  if (!sch_config_legal(cfg, nullptr)) return -1;

  std::mt19937 random(uint32_t(seed) * 2654435761u + 17u);
  const std::vector<uint32_t> image = make_image(frame_w, frame_h, cfg.depth, content, random);
  std::vector<uint8_t> mem;
  sch_encode(cfg, image, mem, nullptr);
  if (corrupted) corrupt(mem, random);

  std::vector<uint32_t> rgb;
  std::vector<SchDecTrace> trace;
  sch_decode_trace(cfg, mem, rgb, nullptr, &trace, &overrun, &bp_unsupported);
  for (const SchDecTrace& entry : trace) {
    RcBlock block;
    block.slice = entry.slice;
    block.n = entry.n;
    block.mode = entry.mode;
    block.two = entry.two_color;
    block.map = int(entry.map);
    block.offset = entry.mode == SCH_MODE_BP ? entry.param + 16 : 0;
    block.param = entry.param;
    block.qp_rc = entry.qp_rc;
    block.block_qp = entry.block_qp < 0 ? 0 : entry.block_qp;
    for (int c = 0; c < 3; ++c)
      for (int i = 0; i < 16; ++i) {
        block.level[c][i] = entry.levels[c][i];
        if (entry.levels[c][i] >= (1 << kValueBits)) block.wide = 1;
      }
    for (int i = 0; i < 16; ++i) block.recon[i] = entry.recon[i];
    blocks.push_back(block);
  }
  sort_coding_order(cfg, blocks);
  return int(blocks.size());
}

// Fields: 0 slice, 1 n, 2 mode, 3 two-color flag, 4 map, 5 offset index,
// 6 rate-control QP, 7 block QP, 8 level wider than the parsed value, 9 DPCM
// predictor or block-prediction offset
extern "C" int rc_field(int index, int field) {
  const RcBlock& block = blocks.at(size_t(index));
  switch (field) {
    case 0: return block.slice;
    case 1: return block.n;
    case 2: return block.mode;
    case 3: return block.two;
    case 4: return block.map;
    case 5: return block.offset;
    case 6: return block.qp_rc;
    case 7: return block.block_qp;
    case 8: return block.wide;
    default: return block.param;
  }
}

extern "C" int rc_level(int index, int comp, int pixel) {
  return blocks.at(size_t(index)).level[comp][pixel];
}

extern "C" int rc_recon(int index, int pixel) {
  return int(blocks.at(size_t(index)).recon[pixel]);
}

extern "C" int rc_overrun() { return overrun ? 1 : 0; }

extern "C" int rc_bp_unsupported() { return bp_unsupported ? 1 : 0; }
