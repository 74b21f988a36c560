// =============================================================================
// sch_model.h : reference model of the Schorl-FBC slice format
// =============================================================================

#ifndef SCH_MODEL_H
#define SCH_MODEL_H

#include <cstdint>
#include <stdexcept>
#include <string>
#include <vector>

// -----------------------------------------------------------------------------
// Modes
// -----------------------------------------------------------------------------

enum SchMode {
  SCH_MODE_TRANSFORM = 0,
  SCH_MODE_DPCM      = 1,
  SCH_MODE_BP        = 2,
  SCH_MODE_MIDPOINT  = 3,
  SCH_MODE_FLAT      = 4  // flat or two-color
};

enum : unsigned {
  SCH_MASK_TRANSFORM = 1u << SCH_MODE_TRANSFORM,
  SCH_MASK_DPCM      = 1u << SCH_MODE_DPCM,
  SCH_MASK_BP        = 1u << SCH_MODE_BP,
  SCH_MASK_MIDPOINT  = 1u << SCH_MODE_MIDPOINT,
  SCH_MASK_FLAT      = 1u << SCH_MODE_FLAT,
  SCH_MASK_ALL       = 0x1Fu
};

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------

// Defaults are the register reset values. The mode mask removes candidates
// from the encoder decision only. Midpoint and flat/two-color are kept
// whatever the mask says, because the budget rule depends on them.
struct SchConfig {
  int      frame_w   = 1920;
  int      frame_h   = 1080;
  int      slice_w   = 480;
  int      slice_h   = 108;
  int      depth     = 8;  // 8 or 10
  int      bpp       = 8;  // 6, 8 or 10
  int      qp_init   = 4;
  uint32_t fm_base   = 0;
  int16_t  th[16]    = {-12000, -10800, -9600, -8400, -7200, -6000,
                        -4800,  -3600,  -2400, -1200, 0,     1200,
                        2400,   3600,   4800,  6000};
  uint8_t  qp[16]    = {0, 0, 0, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12};
  uint32_t lambda[20] = {5,     10,     20,     40,      80,
                         160,   320,    640,    1280,    2560,
                         5120,  10240,  20480,  40960,   81920,
                         163840, 327680, 655360, 1310720, 2621440};
  bool     partial   = false;
  int      win_col0  = 0;
  int      win_col1  = 0;
  int      win_row0  = 0;
  int      win_row1  = 0;
  unsigned mode_mask = SCH_MASK_ALL;
  bool     has_bp    = true;  // build with block prediction
  bool     has_10bit = true;  // build with 10-bit samples
  int      threads   = 0;     // slices in parallel, 0 for one per core
};

// Configuration check of the interface datasheet, section 3.6
bool sch_config_legal(const SchConfig& cfg, std::string* why);

// Smallest legal SLICE_H for a slice width and rate, 0 when none exists
int sch_min_slice_h(int slice_w, int depth, int bpp);

// -----------------------------------------------------------------------------
// Geometry
// -----------------------------------------------------------------------------

int  sch_spr(const SchConfig& cfg);                   // slices per slice row
int  sch_sr(const SchConfig& cfg);                    // slice rows
int  sch_last_w(const SchConfig& cfg);                // width of the last slice
int  sch_slice_width(const SchConfig& cfg, int col);  // width of slice column
int  sch_nb(const SchConfig& cfg, int col);           // blocks in a slice
int  sch_budget(const SchConfig& cfg);                // B in bits
int  sch_slice_bytes(const SchConfig& cfg);           // SLICE_BYTES
int  sch_ns(const SchConfig& cfg);                    // 48-bit slots
int  sch_qp_max(const SchConfig& cfg);                // 2N - 1
int  sch_rf(const SchConfig& cfg);                    // forced-mode reserve
int  sch_tail(const SchConfig& cfg);                  // tail reserve T
int  sch_cost_cap(const SchConfig& cfg, int qp);      // adaptive-mode cost cap
int  sch_s_c(const SchConfig& cfg);                   // largest component group
int  sch_shift(int comp, int qp);                     // s_c(QP), comp 0 = Y

// -----------------------------------------------------------------------------
// Samples
// -----------------------------------------------------------------------------

// Pixels are 30 bits: R in 9:0, G in 19:10, B in 29:20.
void     rgb_to_ycocg(uint32_t rgb, int depth, int& y, int& co, int& cg);
uint32_t ycocg_to_rgb(int y, int co, int cg, int depth);  // clamped

// Recon words: Y in 9:0, Co in 20:10, Cg in 31:21, two's complement.
uint32_t sch_pack_ycocg(int y, int co, int cg);
void     sch_unpack_ycocg(uint32_t word, int& y, int& co, int& cg);

// -----------------------------------------------------------------------------
// Encoder and decoder
// -----------------------------------------------------------------------------

struct BlockInfo {
  int      slice;         // slice index s in the frame
  int      n;             // block index in the slice
  int      mode;          // SchMode
  int      two_color;     // flat/two-color flag
  int      param;         // DPCM predictor 1..7 or block-prediction offset
  int      qp_rc;
  int      block_qp;      // -1 for flat/two-color (exact)
  int      bits;          // exact cost R
  int      header_bits;
  int      group_bits[3][4];  // [component][step]
  uint32_t recon[16];
};

// rgb is the input frame in raster order, the window for a partial update.
// mem is the frame memory image starting at fm_base. It is grown to hold
// every slice of the frame, and only the encoded slices are written. An
// illegal configuration leaves mem alone, as the encoder refuses the frame.
// A size mismatch of rgb throws std::invalid_argument.
void sch_encode(const SchConfig& cfg, const std::vector<uint32_t>& rgb,
                std::vector<uint8_t>& mem, std::vector<BlockInfo>* blocks);

// Decodes the whole frame. overrun is set when any slice needed bits past
// its budget, bp_unsupported when a build without block prediction met one.
void sch_decode(const SchConfig& cfg, const std::vector<uint8_t>& mem,
                std::vector<uint32_t>& rgb, std::vector<BlockInfo>* blocks,
                bool* overrun, bool* bp_unsupported = nullptr);

// -----------------------------------------------------------------------------
// Block traces
// -----------------------------------------------------------------------------

// Column j of the line pair above is slice column x0 - 16 + j.
enum : int { SCH_ABOVE_COLS = 40, SCH_ABOVE_FIRST = -16 };

// One candidate of the encoder decision. levels holds the mapped values m
// in stream order (transform S(h0), S(h1), D(h0), D(h1) per group, others
// pixel order), the codes for midpoint, and for flat/two-color the unsigned
// colours in [c][0] and [c][1].
struct SchTraceMode {
  int      offered;           // candidate formed
  int      allowed;           // after every decision rule
  int      param;             // DPCM predictor or block-prediction offset
  int      two_color;         // flat/two-color only
  uint32_t map;               // two-color map as coded
  int      levels[3][16];
  uint32_t recon[16];         // packed as BlockInfo::recon
  int      header_bits;
  int      group_bits[3][4];  // [component][group]
  int      bits;              // R
  int64_t  dist;              // D
};

struct SchEncTrace {
  int          slice;           // s = slice_row * SPR + slice_col
  int          slice_row;
  int          slice_col;
  int          n;
  int          nb;
  int          block_row;       // within the slice
  int          x0;              // within the slice
  int          width;           // slice width
  int          qp_rc;
  uint32_t     lambda;          // lambda(QPrc)
  int          k_in[3][4];
  int          dpcm_predictor;
  int          has_above;
  int          above[2][3][SCH_ABOVE_COLS];  // [P0, P1][component][column]
  int          above_inside[SCH_ABOVE_COLS];  // 0 off the slice, value 0
  int          source[3][16];   // YCoCg
  SchTraceMode mode[5];         // SchMode order
  int          chosen;          // SchMode
  int          used_before;     // U
  int          fullness;        // F_n
  int          qp_after8;       // QPT(F_n) clamped, QPrc of block n + 8
  int          k_out[3][4];     // k left in the block column
};

struct SchDecTrace {
  int      slice;
  int      slice_row;
  int      slice_col;
  int      n;
  int      block_row;
  int      x0;
  int      width;
  int      mode;            // SchMode as parsed
  int      two_color;
  uint32_t map;
  int      param;           // offset as parsed, or derived DPCM predictor
  int      levels[3][16];   // as parsed, same layout as SchTraceMode
  int      k_in[3][4];
  int      qp_rc;
  int      block_qp;        // -1 for flat/two-color
  int      header_bits;
  int      group_bits[3][4];
  int      bits;
  uint32_t recon[16];
};

// The same as sch_encode and sch_decode, with one trace entry per block in
// the order the hardware codes them: block rows in raster order over the
// frame (or window), so the segments of one slice row interleave. A null
// trace pointer skips the trace.
void sch_encode_trace(const SchConfig& cfg, const std::vector<uint32_t>& rgb,
                      std::vector<uint8_t>& mem,
                      std::vector<BlockInfo>* blocks,
                      std::vector<SchEncTrace>* trace);

void sch_decode_trace(const SchConfig& cfg, const std::vector<uint8_t>& mem,
                      std::vector<uint32_t>& rgb,
                      std::vector<BlockInfo>* blocks,
                      std::vector<SchDecTrace>* trace, bool* overrun,
                      bool* bp_unsupported = nullptr);

// -----------------------------------------------------------------------------
// Slot model
// -----------------------------------------------------------------------------

struct SchSlotTrace {
  std::vector<int8_t> owner;  // per slot: 0 H, 1 Y, 2 Co, 3 Cg, -1 zero
  std::vector<int>    word;   // word index within the owning substream
  int  used;                  // slots assigned
  int  max_fill[4];           // largest fill after a visit
  bool short_of_bits;         // a step found its substream short
};

// Runs the slot model over the blocks of one slice, in block order, from
// their header and group lengths.
void sch_slot_model(const SchConfig& cfg, const std::vector<BlockInfo>& blocks,
                    SchSlotTrace* trace);

#endif
