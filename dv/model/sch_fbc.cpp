// =============================================================================
// sch_fbc.cpp : command-line encoder and decoder on PPM files
// =============================================================================

#include <algorithm>
#include <cctype>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "sch_model.h"

namespace {

// -----------------------------------------------------------------------------
// Files
// -----------------------------------------------------------------------------

struct Image {
  int width = 0;
  int height = 0;
  int depth = 8;
  std::vector<uint32_t> pixels;
};

bool read_file(const std::string& path, std::vector<uint8_t>& data) {
  std::ifstream in(path, std::ios::binary);
  if (!in) return false;
  in.seekg(0, std::ios::end);
  data.resize(size_t(in.tellg()));
  in.seekg(0, std::ios::beg);
  in.read(reinterpret_cast<char*>(data.data()), std::streamsize(data.size()));
  return bool(in);
}

bool write_file(const std::string& path, const std::vector<uint8_t>& data) {
  std::ofstream out(path, std::ios::binary);
  out.write(reinterpret_cast<const char*>(data.data()),
            std::streamsize(data.size()));
  return bool(out);
}

bool read_ppm(const std::string& path, Image& image, std::string& error) {
  std::vector<uint8_t> data;
  if (!read_file(path, data)) {
    error = "cannot read " + path;
    return false;
  }
  size_t pos = 0;
  std::vector<std::string> tokens;
  while (tokens.size() < 4 && pos < data.size()) {
    if (std::isspace(data[pos])) {
      ++pos;
    } else if (data[pos] == '#') {
      while (pos < data.size() && data[pos] != '\n') ++pos;
    } else {
      std::string token;
      while (pos < data.size() && !std::isspace(data[pos]))
        token += char(data[pos++]);
      tokens.push_back(token);
    }
  }
  ++pos;
  if (tokens.size() < 4 || tokens[0] != "P6") {
    error = path + " is not a binary PPM";
    return false;
  }
  image.width = std::atoi(tokens[1].c_str());
  image.height = std::atoi(tokens[2].c_str());
  const int maxval = std::atoi(tokens[3].c_str());
  if (maxval != 255 && maxval != 1023) {
    error = path + " has maxval " + tokens[3] + ", expected 255 or 1023";
    return false;
  }
  image.depth = maxval == 255 ? 8 : 10;
  const size_t bytes_per_sample = maxval == 255 ? 1 : 2;
  const size_t count = size_t(image.width) * image.height;
  if (image.width <= 0 || image.height <= 0 ||
      data.size() < pos + count * 3 * bytes_per_sample) {
    error = path + " is truncated";
    return false;
  }
  image.pixels.resize(count);
  for (size_t i = 0; i < count; ++i) {
    uint32_t sample[3];
    for (int c = 0; c < 3; ++c) {
      const size_t at = pos + (i * 3 + c) * bytes_per_sample;
      sample[c] = bytes_per_sample == 1 ? data[at]
                                        : (uint32_t(data[at]) << 8 | data[at + 1]);
      if (sample[c] > uint32_t(maxval)) sample[c] = uint32_t(maxval);
    }
    image.pixels[i] = sample[0] | sample[1] << 10 | sample[2] << 20;
  }
  return true;
}

bool write_ppm(const std::string& path, const Image& image) {
  const int maxval = image.depth == 10 ? 1023 : 255;
  std::ostringstream header;
  header << "P6\n" << image.width << " " << image.height << "\n" << maxval << "\n";
  const std::string text = header.str();
  std::vector<uint8_t> data(text.begin(), text.end());
  for (uint32_t pixel : image.pixels)
    for (int c = 0; c < 3; ++c) {
      const uint32_t sample = (pixel >> (10 * c)) & 0x3FFu;
      if (maxval == 255) {
        data.push_back(uint8_t(sample));
      } else {
        data.push_back(uint8_t(sample >> 8));
        data.push_back(uint8_t(sample));
      }
    }
  return write_file(path, data);
}

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------

bool parse_list(const std::string& text, std::vector<long>& values) {
  std::stringstream in(text);
  std::string item;
  values.clear();
  while (std::getline(in, item, ':')) {
    char* end = nullptr;
    values.push_back(std::strtol(item.c_str(), &end, 0));
    if (item.empty() || *end) return false;
  }
  return true;
}

unsigned parse_modes(const std::string& text) {
  char* end = nullptr;
  const unsigned long value = std::strtoul(text.c_str(), &end, 0);
  if (!text.empty() && !*end) return unsigned(value);
  unsigned mask = 0;
  std::stringstream in(text);
  std::string item;
  while (std::getline(in, item, '+')) {
    if (item == "transform") mask |= SCH_MASK_TRANSFORM;
    else if (item == "dpcm") mask |= SCH_MASK_DPCM;
    else if (item == "bp") mask |= SCH_MASK_BP;
    else if (item == "midpoint") mask |= SCH_MASK_MIDPOINT;
    else if (item == "flat") mask |= SCH_MASK_FLAT;
    else return ~0u;
  }
  return mask;
}

// Keys that the input image can fill in when they are not given
struct Explicit {
  bool frame = false;
  bool depth = false;
  bool bpp = false;
  bool slice_h = false;
};

bool apply_setting(SchConfig& cfg, Explicit& given, const std::string& key,
                   const std::string& value, std::string& error) {
  std::vector<long> list;
  if (!parse_list(value, list) || list.empty()) {
    if (key == "mode_mask") {
      cfg.mode_mask = parse_modes(value);
      if (cfg.mode_mask == ~0u) error = "bad mode list " + value;
      return cfg.mode_mask != ~0u;
    }
    if (key == "slice_h" && value == "auto") return true;
    error = "bad value for " + key;
    return false;
  }
  const long v = list[0];
  if (key == "frame_w") cfg.frame_w = int(v), given.frame = true;
  else if (key == "frame_h") cfg.frame_h = int(v), given.frame = true;
  else if (key == "slice_w") cfg.slice_w = int(v);
  else if (key == "slice_h") cfg.slice_h = int(v), given.slice_h = true;
  else if (key == "depth") cfg.depth = int(v), given.depth = true;
  else if (key == "bpp") cfg.bpp = int(v), given.bpp = true;
  else if (key == "qp_init") cfg.qp_init = int(v);
  else if (key == "fm_base") cfg.fm_base = uint32_t(v);
  else if (key == "partial") cfg.partial = v != 0;
  else if (key == "win_col0") cfg.win_col0 = int(v);
  else if (key == "win_col1") cfg.win_col1 = int(v);
  else if (key == "win_row0") cfg.win_row0 = int(v);
  else if (key == "win_row1") cfg.win_row1 = int(v);
  else if (key == "mode_mask") cfg.mode_mask = unsigned(v);
  else if (key == "has_bp") cfg.has_bp = v != 0;
  else if (key == "threads") cfg.threads = int(v);
  else if (key == "lambda" || key == "th" || key == "qp") {
    const size_t size = key == "lambda" ? 20 : 16;
    if (list.size() != size) {
      error = key + " needs " + std::to_string(size) + " values";
      return false;
    }
    for (size_t i = 0; i < size; ++i) {
      if (key == "lambda") cfg.lambda[i] = uint32_t(list[i]) & 0xFFFFFFu;
      else if (key == "th") cfg.th[i] = int16_t(list[i]);
      else cfg.qp[i] = uint8_t(list[i] & 31);
    }
  } else {
    error = "unknown key " + key;
    return false;
  }
  return true;
}

// Largest even divisor of the frame height up to 108 that is legal
int auto_slice_h(const SchConfig& cfg) {
  const int smallest = sch_min_slice_h(cfg.slice_w, cfg.depth, cfg.bpp);
  for (int height = std::min(108, cfg.frame_h); height >= 2; --height)
    if (height % 2 == 0 && cfg.frame_h % height == 0 && height >= smallest)
      return height;
  return 0;
}

void usage() {
  std::cerr << "usage: sch_fbc encode|decode|roundtrip [--cfg key=value,...] "
               "[--stats] input output\n"
               "  encode    PPM to frame memory image\n"
               "  decode    frame memory image to PPM\n"
               "  roundtrip PPM to PPM through the encoder and decoder\n"
               "keys: frame_w frame_h slice_w slice_h(number|auto) depth bpp "
               "qp_init fm_base partial win_col0 win_col1 win_row0 win_row1 "
               "mode_mask(number|transform+dpcm+bp+midpoint+flat) has_bp threads, "
               "lambda (20 values) th and qp (16 values) separated by ':'\n";
}

void print_stats(const SchConfig& cfg, const std::vector<BlockInfo>& blocks,
                 double seconds) {
  static const char* names[5] = {"transform", "dpcm", "bp", "midpoint", "flat"};
  long count[5] = {0, 0, 0, 0, 0};
  long two_color = 0;
  double bits = 0;
  double qp = 0;
  for (const BlockInfo& block : blocks) {
    ++count[block.mode];
    two_color += block.two_color;
    bits += block.bits;
    qp += block.qp_rc;
  }
  const double total = blocks.empty() ? 1.0 : double(blocks.size());
  std::fprintf(stderr, "blocks %zu  bits/pixel %.3f  mean QP %.2f  encode %.3f s\n",
               blocks.size(), bits / total / 16.0, qp / total, seconds);
  for (int m = 0; m < 5; ++m)
    std::fprintf(stderr, "  %-9s %6.2f %%\n", names[m], 100.0 * count[m] / total);
  std::fprintf(stderr, "  two-color %6.2f %%\n", 100.0 * two_color / total);
  (void)cfg;
}

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------

int main(int argc, char** argv) {
  if (argc < 4) {
    usage();
    return 2;
  }
  const std::string command = argv[1];
  std::string settings;
  bool stats = false;
  std::vector<std::string> files;
  for (int i = 2; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--cfg" && i + 1 < argc) settings = argv[++i];
    else if (arg == "--stats") stats = true;
    else files.push_back(arg);
  }
  if (files.size() != 2 ||
      (command != "encode" && command != "decode" && command != "roundtrip")) {
    usage();
    return 2;
  }

  SchConfig cfg;
  Explicit given;
  std::string error;
  bool auto_height = false;
  std::stringstream list(settings);
  std::string item;
  while (std::getline(list, item, ',')) {
    const size_t equal = item.find('=');
    if (equal == std::string::npos) {
      std::cerr << "sch_fbc: setting without '=': " << item << "\n";
      return 2;
    }
    const std::string key = item.substr(0, equal);
    const std::string value = item.substr(equal + 1);
    if (key == "slice_h" && value == "auto") auto_height = true;
    if (!apply_setting(cfg, given, key, value, error)) {
      std::cerr << "sch_fbc: " << error << "\n";
      return 2;
    }
  }

  Image image;
  if (command != "decode") {
    if (!read_ppm(files[0], image, error)) {
      std::cerr << "sch_fbc: " << error << "\n";
      return 1;
    }
    if (!given.depth) cfg.depth = image.depth;
    if (!given.bpp && cfg.depth == 10) cfg.bpp = 10;
    if (cfg.depth != image.depth) {
      std::cerr << "sch_fbc: image depth " << image.depth
                << " differs from depth " << cfg.depth << "\n";
      return 1;
    }
    if (!given.frame && !cfg.partial) {
      cfg.frame_w = image.width;
      cfg.frame_h = image.height;
    }
  } else if (!given.bpp && cfg.depth == 10) {
    cfg.bpp = 10;
  }
  if (auto_height || (!given.slice_h && cfg.frame_h % cfg.slice_h != 0)) {
    cfg.slice_h = auto_slice_h(cfg);
  }

  std::string why;
  SchConfig check = cfg;
  if (command != "encode") check.partial = false;
  if (!sch_config_legal(check, &why)) {
    std::cerr << "sch_fbc: illegal configuration: " << why << "\n";
    return 1;
  }

  std::vector<uint8_t> mem;
  std::vector<BlockInfo> blocks;
  if (command == "decode") {
    if (!read_file(files[0], mem)) {
      std::cerr << "sch_fbc: cannot read " << files[0] << "\n";
      return 1;
    }
  } else {
    const auto start = std::chrono::steady_clock::now();
    try {
      sch_encode(cfg, image.pixels, mem, &blocks);
    } catch (const std::exception& failure) {
      std::cerr << "sch_fbc: " << failure.what() << "\n";
      return 1;
    }
    const double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start)
            .count();
    if (stats) print_stats(cfg, blocks, seconds);
    if (command == "encode") {
      if (!write_file(files[1], mem)) {
        std::cerr << "sch_fbc: cannot write " << files[1] << "\n";
        return 1;
      }
      return 0;
    }
  }

  Image decoded;
  bool overrun = false;
  sch_decode(cfg, mem, decoded.pixels, nullptr, &overrun);
  decoded.width = cfg.frame_w;
  decoded.height = cfg.frame_h;
  decoded.depth = cfg.depth;
  if (overrun) std::cerr << "sch_fbc: parse overrun\n";
  if (!write_ppm(files[1], decoded)) {
    std::cerr << "sch_fbc: cannot write " << files[1] << "\n";
    return 1;
  }
  return command == "roundtrip" && overrun ? 1 : 0;
}
