// =============================================================================
// sch_loop_tb.cpp : model frames and traces for the loop testbench
// =============================================================================

#include <algorithm>
#include <cstdlib>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../../model/sch_model.h"

namespace {

// -----------------------------------------------------------------------------
// Scenarios and contents
// -----------------------------------------------------------------------------

enum Scenario { kMixed = 0, kRate = 1, kAlternate = 2, kNoise = 3, kBudget = 4 };

enum Content { kSmooth, kNoiseContent, kTwoColor, kAlternating, kTexture, kRamp, kLines, kShifted };

constexpr int kContents = 8;

struct Frame {
  SchConfig                cfg;
  std::vector<SchEncTrace> trace;
  int                      budget = 0;
  int                      reserve_f = 0;
  int                      reserve_t = 0;
};

std::mt19937 rng;
Frame        frame;

uint32_t pack_rgb(int r, int g, int b, int depth) {
  const int top = (1 << depth) - 1;
  r = std::clamp(r, 0, top);
  g = std::clamp(g, 0, top);
  b = std::clamp(b, 0, top);
  return uint32_t(r) | uint32_t(g) << 10 | uint32_t(b) << 20;
}

int random_below(int limit) { return int(rng() % uint32_t(limit)); }

// Level of a whole line, unrelated to the lines around it
int line_level(int y, int top) {
  const uint32_t hash = uint32_t(y) * 2654435761u;
  return int((hash >> 8) % uint32_t(top / 2));
}

uint32_t content_pixel(Content kind, int x, int y, int depth, const int palette[3][3]) {
  const int top = (1 << depth) - 1;
  const int scale = 1 << (depth - 8);
  switch (kind) {
    case kNoiseContent:
      return pack_rgb(random_below(top + 1), random_below(top + 1), random_below(top + 1), depth);

    case kTwoColor: {
      const int* colour = palette[((x / 3) ^ (y / 2)) & 1];
      return pack_rgb(colour[0], colour[1], colour[2], depth);
    }

    // DPCM blocks between two-color blocks built from the same two lines
    case kAlternating: {
      const bool odd = (x / 8) & 1;
      const int line = (odd && (rng() & 1)) ? y ^ 1 : y;
      const int base = line_level(line, top);
      const int value = odd ? base : base + (x % 8) * 3 * scale;
      const int tint = int((uint32_t(line) * 2654435761u >> 20) % 40u) * scale;
      return pack_rgb(value, value + tint, top - value, depth);
    }

    case kTexture: {
      const int grain = random_below(48 * scale);
      return pack_rgb(palette[2][0] * scale + grain, palette[2][1] * scale + grain / 2,
                      palette[2][2] * scale + (x & 3) * 9 * scale, depth);
    }

    case kRamp: {
      const int value = (x * 3 + y * 2) * scale;
      const int wobble = random_below(3) - 1;
      return pack_rgb((value + wobble) % (top + 1), (value / 2 + 40 * scale + wobble) % (top + 1),
                      top - value % (top + 1), depth);
    }

    // ramps moved three columns per block row, for block prediction
    case kShifted: {
      const int shifted = x + 3 * (y / 2) + 11 * (y & 1);
      const int value = std::abs(shifted % 96 - 48) * 3 * scale;
      return pack_rgb(value, top - value / 2, (value + 64 * scale) % (top + 1), depth);
    }

    // smooth along each line, unpredictable from the line above
    case kLines: {
      const int value = line_level(y, top) + (x % 32) * scale;
      const int tint = int((uint32_t(y) * 2654435761u >> 20) % 40u) * scale;
      return pack_rgb(value, value + tint, top - value, depth);
    }

    default: {
      const int value = 40 * scale + (x + 2 * y) * scale / 2;
      const int wobble = random_below(5) - 2;
      return pack_rgb(value + wobble, value / 2 + 60 * scale + wobble,
                      200 * scale - value / 3 + wobble, depth);
    }
  }
}

// -----------------------------------------------------------------------------
// Geometry
// -----------------------------------------------------------------------------

void pick_rate(SchConfig& cfg, bool has_10bit) {
  const int choice = random_below(has_10bit ? 3 : 2);
  cfg.depth = choice == 2 ? 10 : 8;
  cfg.bpp = choice == 2 ? 10 : (choice == 0 ? 6 : 8);
}

// Slices per row, slice width and a last slice that may be narrow
void pick_geometry(SchConfig& cfg, int spr, int slice_w, bool narrow_last, int slice_rows) {
  cfg.slice_w = slice_w;
  const int last_w = narrow_last ? 8 * (1 + random_below(slice_w / 8)) : slice_w;
  cfg.frame_w = (spr - 1) * slice_w + last_w;
  cfg.slice_h = sch_min_slice_h(slice_w, cfg.depth, cfg.bpp) + 2 * random_below(2);
  cfg.frame_h = cfg.slice_h * slice_rows;
}

void random_tables(SchConfig& cfg, bool cheap_bits) {
  for (int entry = 0; entry < 16; ++entry) {
    cfg.th[entry] = int16_t(-200 + entry * (40 + random_below(60)));
    cfg.qp[entry] = uint8_t(std::min(entry + random_below(3), 2 * cfg.depth + 2));
  }
  for (int entry = 0; entry < 20; ++entry) {
    cfg.lambda[entry] = cheap_bits ? uint32_t(1 + random_below(4))
                                   : uint32_t(20) << std::min(entry, 12);
  }
  cfg.qp_init = random_below(2 * cfg.depth);
}

std::vector<uint32_t> make_image(const SchConfig& cfg, Scenario scenario, int index) {
  std::vector<uint32_t> image(size_t(cfg.frame_w) * size_t(cfg.frame_h));
  int palette[3][3];
  for (auto& colour : palette)
    for (int& value : colour) value = random_below(256);

  // Mixed frames change content every few block columns and block rows.
  const int region_w = 8 * (1 + random_below(6));
  const int region_h = 2 * (1 + random_below(3));
  std::vector<Content> regions;
  const int across = (cfg.frame_w + region_w - 1) / region_w;
  const int down = (cfg.frame_h + region_h - 1) / region_h;
  for (int index = 0; index < across * down; ++index)
    regions.push_back(Content(random_below(kContents)));

  for (int y = 0; y < cfg.frame_h; ++y) {
    for (int x = 0; x < cfg.frame_w; ++x) {
      Content kind = kSmooth;
      switch (scenario) {
        case kRate: {
          // DPCM, alternation and block prediction, one per slice row
          static const Content rate_kinds[3] = {kLines, kAlternating, kShifted};
          kind = rate_kinds[(index + y / cfg.slice_h) % 3];
          break;
        }
        case kAlternate: kind = kAlternating; break;
        case kNoise: kind = kNoiseContent; break;
        case kBudget: kind = (x / 16) & 1 ? kTexture : kLines; break;
        default: kind = regions[size_t((y / region_h) * across + x / region_w)]; break;
      }
      image[size_t(y) * size_t(cfg.frame_w) + size_t(x)] =
          content_pixel(kind, x, y, cfg.depth, palette);
    }
  }
  return image;
}

SchConfig make_config(int index, Scenario scenario, bool has_10bit) {
  SchConfig cfg;
  cfg.threads = 1;
  pick_rate(cfg, has_10bit);
  switch (scenario) {
    case kRate:
      // the widest row of the smallest slices first
      pick_geometry(cfg, index == 0 ? 30 : 1 + random_below(30), 64, index != 0, 2);
      random_tables(cfg, false);
      break;
    case kNoise:
      if (index < 3) {
        cfg.depth = index == 2 ? 10 : 8;
        cfg.bpp = index == 2 ? 10 : (index == 0 ? 6 : 8);
        if (!has_10bit && cfg.depth == 10) cfg.bpp = 8, cfg.depth = 8;
      }
      // the register reset tables, under which noise must be all midpoint
      pick_geometry(cfg, 1 + random_below(6), 64 + 8 * random_below(8), true, 1);
      break;
    case kBudget:
      pick_geometry(cfg, 1 + random_below(4), 64 + 8 * random_below(4), index & 1, 2);
      random_tables(cfg, true);
      for (auto& qp : cfg.qp) qp = uint8_t(random_below(2));
      cfg.qp_init = 0;
      break;
    case kAlternate:
      pick_geometry(cfg, 1 + random_below(8), 64 + 8 * random_below(4), index & 1, 2);
      random_tables(cfg, false);
      break;
    default: {
      const int spr = index == 0 ? 30 : (random_below(3) == 0 ? 1 + random_below(3)
                                                              : 1 + random_below(30));
      pick_geometry(cfg, spr, 64 + 8 * random_below(spr > 10 ? 2 : 10), random_below(2),
                    1 + random_below(2));
      // an 8-pixel last slice
      if (index == 1) cfg.frame_w = (spr - 1) * cfg.slice_w + 8;
      random_tables(cfg, random_below(4) == 0);
      break;
    }
  }
  return cfg;
}

const SchEncTrace& block_at(int index) { return frame.trace[size_t(index)]; }

uint32_t pack_source(const SchEncTrace& block, int pixel) {
  return sch_pack_ycocg(block.source[0][pixel], block.source[1][pixel], block.source[2][pixel]);
}

}  // namespace

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------

extern "C" void loop_seed(int seed) { rng.seed(uint32_t(seed) * 7919u + 13u); }

extern "C" int loop_frame(int index, int scenario, unsigned char has_10bit, unsigned char has_bp,
                          int present) {
  const Scenario kind = Scenario(scenario);
  std::string why;
  for (int attempt = 0; attempt < 100; ++attempt) {
    frame = Frame();
    frame.cfg = make_config(index, kind, has_10bit != 0);
    frame.cfg.has_bp = has_bp != 0;
    frame.cfg.has_10bit = has_10bit != 0;
    frame.cfg.mode_mask = unsigned(present) & SCH_MASK_ALL;
    if (sch_config_legal(frame.cfg, &why)) break;
  }
  if (!sch_config_legal(frame.cfg, &why)) {
    std::printf("sch_loop_tb: no legal configuration: %s\n", why.c_str());
    return 0;
  }
  frame.budget = sch_budget(frame.cfg);
  frame.reserve_f = sch_rf(frame.cfg);
  frame.reserve_t = sch_tail(frame.cfg);

  const std::vector<uint32_t> image = make_image(frame.cfg, kind, index);
  std::vector<uint8_t> memory;
  sch_encode_trace(frame.cfg, image, memory, nullptr, &frame.trace);
  std::printf("sch_loop_tb: frame %d: %dx%d, slices %dx%d, %d bit at %d bpp, %zu blocks\n",
              index, frame.cfg.frame_w, frame.cfg.frame_h, frame.cfg.slice_w, frame.cfg.slice_h,
              frame.cfg.depth, frame.cfg.bpp, frame.trace.size());
  return int(frame.trace.size());
}

extern "C" void loop_config(int* depth10, int* bpp, int* qp_init, int* budget, int* reserve_f,
                            int* reserve_t, int* spr) {
  *depth10 = frame.cfg.depth == 10;
  *bpp = frame.cfg.bpp;
  *qp_init = frame.cfg.qp_init;
  *budget = frame.budget;
  *reserve_f = frame.reserve_f;
  *reserve_t = frame.reserve_t;
  *spr = sch_spr(frame.cfg);
}

extern "C" int loop_lambda(int entry) { return int(frame.cfg.lambda[entry]); }

extern "C" void loop_qp_entry(int entry, int* qp, int* th) {
  *qp = frame.cfg.qp[entry];
  *th = frame.cfg.th[entry];
}

// -----------------------------------------------------------------------------
// Blocks
// -----------------------------------------------------------------------------

extern "C" void loop_tag(int index, int* fields) {
  const SchEncTrace& block = block_at(index);
  const int spr = sch_spr(frame.cfg);
  const int rows = frame.cfg.slice_h / 2;
  fields[0] = block.slice;
  fields[1] = block.slice_col;
  fields[2] = block.slice_row;
  fields[3] = block.x0 / 8;
  fields[4] = block.slice_col * (frame.cfg.slice_w / 8);
  fields[5] = block.width / 8;
  fields[6] = block.block_row;
  fields[7] = block.n;
  fields[8] = block.nb;
  fields[9] = block.slice_col == spr - 1 && block.x0 + 8 == block.width &&
              block.block_row == rows - 1;
}

extern "C" void loop_block(int index, int* qp, int* pred, int* above_valid, int* mode,
                           int* block_qp, int* qp_ahead, int* limited) {
  const SchEncTrace& block = block_at(index);
  *qp = block.qp_rc;
  *pred = block.dpcm_predictor;
  *above_valid = block.has_above;
  *mode = block.chosen;
  switch (block.chosen) {
    case SCH_MODE_MIDPOINT: *block_qp = sch_qp_max(frame.cfg); break;
    case SCH_MODE_FLAT: *block_qp = 0; break;
    default: *block_qp = block.qp_rc; break;
  }
  *qp_ahead = block.qp_after8;

  // A candidate that the budget rule alone refuses
  const int64_t reserve =
      int64_t(frame.reserve_f) * (block.nb - block.n - 1) + frame.reserve_t;
  const bool qualifying = block.mode[SCH_MODE_FLAT].offered != 0;
  *limited = 0;
  for (int mode = 0; mode < 5; ++mode) {
    const SchTraceMode& candidate = block.mode[mode];
    const bool adaptive = mode <= SCH_MODE_BP;
    const bool other_rules = (!qualifying || candidate.dist == 0) &&
                             (!adaptive || candidate.bits <= sch_cost_cap(frame.cfg, block.qp_rc));
    if (candidate.offered && other_rules &&
        block.used_before + candidate.bits + reserve > frame.budget)
      *limited = 1;
  }
}

extern "C" int loop_source(int index, int pixel) {
  return int(pack_source(block_at(index), pixel));
}

extern "C" unsigned char loop_above(int index, int line, int column, int* value) {
  const SchEncTrace& block = block_at(index);
  if (!block.has_above || !block.above_inside[column]) return 0;
  *value = int(sch_pack_ycocg(block.above[line][0][column], block.above[line][1][column],
                              block.above[line][2][column]));
  return 1;
}

extern "C" int loop_k_in(int index, int comp, int group) {
  return block_at(index).k_in[comp][group];
}

extern "C" int loop_k_left(int index, int comp, int group) {
  return block_at(index).k_out[comp][group];
}

extern "C" void loop_cand(int index, int mode, int* offered, int* cost, long long* distortion,
                          int* header_bits, int* param, int* two, int* map) {
  const SchTraceMode& candidate = block_at(index).mode[mode];
  *offered = candidate.offered;
  *cost = candidate.bits;
  *distortion = candidate.dist;
  *header_bits = candidate.header_bits;
  *param = candidate.param;
  *two = candidate.two_color;
  *map = int(candidate.map);
}

extern "C" int loop_cand_value(int index, int mode, int comp, int pixel) {
  return block_at(index).mode[mode].levels[comp][pixel];
}

extern "C" int loop_cand_group(int index, int mode, int comp, int group) {
  return block_at(index).mode[mode].group_bits[comp][group];
}

extern "C" int loop_cand_recon(int index, int mode, int pixel) {
  return int(block_at(index).mode[mode].recon[pixel]);
}
