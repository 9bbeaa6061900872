// Reference model command-driven top
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <iterator>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "context.h"
#include "recon/recon.h"
#include "records.h"
#include "syntax.h"

using namespace ntv;

namespace {

const char* const kStatusNames[] = {"OK", "CONCEALED", "BUS_ERROR", "TIMEOUT", "ABORTED", "UNSUPPORTED", "BAD_COMMAND"};
const char* const kStructNames[] = {"frame", "top", "bottom", "pair", "mbaff"};

struct Window {
  unsigned x = 0;
  unsigned y = 0;
  unsigned width = 0;
  unsigned height = 0;
};

struct Context {
  std::unique_ptr<DecoderContext> decoder;
  Recon recon;
  std::vector<uint8_t> ring;
  std::map<int, Window> windows;
  std::ofstream yuv;
  std::ofstream emap;
  std::ofstream before_deblock;
  bool open = false;
  unsigned pictures = 0;
};

// Numbers as in the command verbs: 0x8000_0000, 183422, 48M
bool parse_number(std::string text, uint64_t& value) {
  std::string digits;
  for (char c : text)
    if (c != '_') digits += c;
  if (digits.empty()) return false;
  uint64_t scale = 1;
  char last = digits.back();
  if (last == 'K' || last == 'k') scale = 1ull << 10;
  if (last == 'M' || last == 'm') scale = 1ull << 20;
  if (last == 'G' || last == 'g') scale = 1ull << 30;
  if (scale != 1) digits.pop_back();
  char* end = nullptr;
  value = std::strtoull(digits.c_str(), &end, 0) * scale;
  return end && *end == '\0';
}

void usage() {
  std::fprintf(stderr, "usage: ntv_model [--bins] <commands.txt> <output folder>\n");
  std::fprintf(stderr, "       ntv_model --headers <stream.264>\n");
}

// Print every header syntax element of a stream, one NAL unit per block
int dump_headers(const std::string& path) {
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    std::fprintf(stderr, "model: cannot read %s\n", path.c_str());
    return 2;
  }
  std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  ParamStore store;
  for (const NalUnit& nal : split_annexb(bytes)) {
    Trace trace;
    trace.enabled = true;
    try {
      if (nal.nal_unit_type == 7) {
        Sps sps = parse_sps(nal, &trace);
        store.sps[sps.id] = sps;
      } else if (nal.nal_unit_type == 8) {
        Pps pps = parse_pps(nal, store, &trace);
        store.pps[pps.id] = pps;
      } else if (nal.nal_unit_type == 1 || nal.nal_unit_type == 5) {
        parse_slice_header(nal, store, &trace);
      } else {
        continue;
      }
    } catch (const SyntaxError& e) {
      std::printf("error %s\n", e.what());
    }
    std::printf("nal %u\n", nal.nal_unit_type);
    for (const auto& element : trace.elements) std::printf("%s %lld\n", element.first.c_str(), (long long)element.second);
  }
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> args(argv + 1, argv + argc);
  if (args.size() == 2 && args[0] == "--headers") return dump_headers(args[1]);
  bool trace_bins = !args.empty() && args[0] == "--bins";
  if (trace_bins) args.erase(args.begin());
  if (args.size() != 2) {
    usage();
    return 2;
  }
  std::string script_path = args[0];
  std::string out_dir = args[1];
  std::ifstream script(script_path);
  if (!script) {
    std::fprintf(stderr, "model: cannot read %s\n", script_path.c_str());
    return 2;
  }
  std::string script_dir = script_path.find('/') == std::string::npos ? "." : script_path.substr(0, script_path.rfind('/'));

  std::ofstream completions(out_dir + "/completions.txt");
  std::ofstream mb_syntax(out_dir + "/mb_syntax.txt");
  std::ofstream motion(out_dir + "/motion.txt");
  std::ofstream bins;
  if (trace_bins) bins.open(out_dir + "/cabac_bins.txt");
  if (!completions || !mb_syntax) {
    std::fprintf(stderr, "model: cannot write into %s\n", out_dir.c_str());
    return 2;
  }

  std::map<unsigned, Context> contexts;
  unsigned job = 0;
  int errors = 0;

  // Write one completion entry, and the picture of a PIC entry
  auto complete = [&](unsigned ctx, const CplEntry& e) {
    if (e.kind == CPL_PIC) {
      completions << "PIC ctx=" << unsigned(e.ctx) << " tag=" << e.tag << " slot=" << unsigned(e.slot)
                  << " poc=" << int32_t(e.word2) << " struct=" << kStructNames[e.code % 5] << " errmb=" << e.word3
                  << "\n";
      Context& c = contexts[ctx];
      const Frame* frame = c.recon.slot_frame(e.slot);
      const Window& w = c.windows[e.slot];
      if (!frame) {
        std::fprintf(stderr, "model: no reconstructed picture in slot %u\n", unsigned(e.slot));
        errors++;
        return;
      }
      for (unsigned y = 0; y < w.height; y++)
        c.yuv.write(reinterpret_cast<const char*>(&frame->luma.samples[(w.y + y) * frame->luma.width + w.x]), w.width);
      for (const Plane* plane : {&frame->cb, &frame->cr})
        for (unsigned y = 0; y < w.height / 2; y++)
          c.yuv.write(reinterpret_cast<const char*>(&plane->samples[(w.y / 2 + y) * plane->width + w.x / 2]),
                      w.width / 2);

      // Error map of the whole coded picture
      const std::vector<uint8_t>* map = c.recon.slot_emap(e.slot);
      if (map) c.emap.write(reinterpret_cast<const char*>(map->data()), std::streamsize(map->size()));
      c.pictures++;
    } else {
      completions << "DONE ctx=" << unsigned(e.ctx) << " tag=" << e.tag << " status=" << kStatusNames[e.code % 7]
                  << " slices=" << e.word2 << " bad_slices=" << e.word3 << "\n";
    }
  };
  auto done = [&](unsigned ctx, uint32_t tag, uint8_t status) {
    CplEntry e;
    e.kind = CPL_DONE;
    e.ctx = uint8_t(ctx);
    e.tag = tag;
    e.code = status;
    complete(ctx, e);
  };

  std::string line;
  unsigned line_number = 0;
  while (std::getline(script, line)) {
    line_number++;
    if (line.find('#') != std::string::npos) line.erase(line.find('#'));
    std::istringstream words(line);
    std::string verb;
    if (!(words >> verb)) continue;
    std::map<std::string, std::string> fields;
    std::string word;
    while (words >> word) {
      auto eq = word.find('=');
      if (eq == std::string::npos) {
        std::fprintf(stderr, "model: line %u: bad field %s\n", line_number, word.c_str());
        return 2;
      }
      fields[word.substr(0, eq)] = word.substr(eq + 1);
    }
    auto number = [&](const char* name, uint64_t fallback, bool required) {
      uint64_t v = fallback;
      if (!fields.count(name)) {
        if (required) {
          std::fprintf(stderr, "model: line %u: %s needs %s=\n", line_number, verb.c_str(), name);
          std::exit(2);
        }
        return v;
      }
      if (!parse_number(fields[name], v)) {
        std::fprintf(stderr, "model: line %u: bad number %s\n", line_number, fields[name].c_str());
        std::exit(2);
      }
      return v;
    };
    unsigned ctx = unsigned(number("ctx", 0, true));
    uint32_t tag = uint32_t(number("tag", 0, false));

    // Number every command in ring order, refused ones included, as ntv_host does
    unsigned command_job = job;
    job = (job + 1) % 16;
    std::printf("model: %s ctx=%u\n", verb.c_str(), ctx);
    std::fflush(stdout);
    if (ctx >= 16) {
      done(ctx & 15, tag, ST_BAD_COMMAND);
      continue;
    }
    Context& c = contexts[ctx];

    if (verb == "OPEN") {
      OpenParams p;
      p.dpb_base = number("dpb", 0, true);
      p.slots = unsigned(number("slots", 0, true));
      p.slot_bytes = number("slot_size", 0, false);
      p.ibuf_base = number("ibuf", 0, true);
      p.ibuf_bytes = number("ibuf_len", 0, true);
      if (c.open || p.slots < 3 || p.slots > 32 || p.ibuf_bytes < 0x40000 + 0x10000) {
        done(ctx, tag, ST_BAD_COMMAND);
        continue;
      }
      c.open = true;
      c.ring.clear();
      c.windows.clear();
      // A context opened again appends to its picture files
      if (!c.yuv.is_open()) {
        c.yuv.open(out_dir + "/output_ctx" + std::to_string(ctx) + ".yuv", std::ios::binary | std::ios::trunc);
        c.emap.open(out_dir + "/emap_ctx" + std::to_string(ctx) + ".bin", std::ios::binary | std::ios::trunc);
        c.before_deblock.open(out_dir + "/predeblock_ctx" + std::to_string(ctx) + ".yuv",
                              std::ios::binary | std::ios::trunc);
      }
      c.recon.on_picture = [&c, &motion, ctx](const PictureResult& result) {
        // Motion of every macroblock, 4x4 blocks in luma4x4BlkIdx order
        // MBAFF frames keep their macroblocks in raster order and name them by CurrMbAddr
        std::size_t width = result.pic.width_mbs;
        for (std::size_t index = 0; index < result.mbs.size(); index++) {
          const MbState& mb = result.mbs[index];
          if (!mb.decoded) continue;
          std::size_t addr = index;
          if (result.pic.mbaff) addr = 2 * ((index / width / 2) * width + index % width) + (index / width) % 2;
          motion << "ctx=" << ctx << " pic=" << result.pic.serial << " mb=" << addr << " intra=" << mb.intra;
          if (!mb.intra)
            for (int blk = 0; blk < 16; blk++) {
              int raster = (((blk >> 3) & 1) * 2 + ((blk >> 1) & 1)) * 4 + ((blk >> 2) & 1) * 2 + (blk & 1);
              const BlockMotion& b = mb.blocks[raster];
              motion << " " << blk << "=";
              for (int list = 0; list < 2; list++) {
                if (list) motion << "/";
                if (b.ref_idx[list] < 0)
                  motion << "-";
                else
                  motion << b.ref_idx[list] << ":" << b.mv[list].x << "," << b.mv[list].y;
              }
            }
          motion << "\n";
        }

        // A field picture is reconstructed at half height; only frames go to the file
        if (result.pic.structure != FIELD_FRAME) return;
        const Window& w = c.windows[result.pic.slot];
        const Frame& frame = result.before_deblock;
        for (unsigned y = 0; y < w.height; y++)
          c.before_deblock.write(reinterpret_cast<const char*>(&frame.luma.samples[(w.y + y) * frame.luma.width + w.x]),
                                 w.width);
        for (const Plane* plane : {&frame.cb, &frame.cr})
          for (unsigned y = 0; y < w.height / 2; y++)
            c.before_deblock.write(
                reinterpret_cast<const char*>(&plane->samples[(w.y / 2 + y) * plane->width + w.x / 2]), w.width / 2);
      };
      ContextSink sink;
      sink.record = [&c](const Record& rec) {
        append_record(c.ring, rec);
        c.recon.record(rec);
      };
      sink.completion = [&complete, ctx](const CplEntry& e) { complete(ctx, e); };
      sink.mb_line = [&mb_syntax](const std::string& text) { mb_syntax << text << "\n"; };
      if (trace_bins) sink.bins = [&bins](const std::string& text) { bins << text << "\n"; };
      sink.log = [ctx](const std::string& text) { std::printf("model: ctx %u: %s\n", ctx, text.c_str()); };
      sink.window = [&c](int slot, unsigned x, unsigned y, unsigned width, unsigned height) {
        c.windows[slot] = Window{x, y, width, height};
      };
      c.decoder.reset(new DecoderContext(ctx, p, sink));
      done(ctx, tag, ST_OK);
    } else if (verb == "DECODE") {
      if (!c.open) {
        done(ctx, tag, ST_BAD_COMMAND);
        continue;
      }
      std::string file = fields["file"];
      std::ifstream in(file, std::ios::binary);
      if (!in && !file.empty() && file[0] != '/') in.open(script_dir + "/" + file, std::ios::binary);
      if (!in) {
        std::fprintf(stderr, "model: cannot read %s\n", file.c_str());
        return 2;
      }
      std::vector<uint8_t> bytes((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());

      // Take one part of the file when offset= and len= are given
      if (fields.count("offset") || fields.count("len")) {
        uint64_t offset = std::min<uint64_t>(number("offset", 0, false), bytes.size());
        uint64_t length = std::min<uint64_t>(number("len", bytes.size(), false), bytes.size() - offset);
        bytes = std::vector<uint8_t>(bytes.begin() + long(offset), bytes.begin() + long(offset + length));
      }
      c.decoder->decode(bytes, tag, command_job);
    } else if (verb == "FLUSH") {
      if (!c.open) {
        done(ctx, tag, ST_BAD_COMMAND);
        continue;
      }
      c.decoder->flush(tag, command_job);
    } else if (verb == "CLOSE") {
      if (!c.open) {
        done(ctx, tag, ST_BAD_COMMAND);
        continue;
      }
      c.decoder->close(tag);
      c.open = false;
    } else {
      std::fprintf(stderr, "model: line %u: unknown verb %s\n", line_number, verb.c_str());
      return 2;
    }
  }

  // Ring bytes and a summary per context
  for (auto& item : contexts) {
    Context& c = item.second;
    std::ofstream ring(out_dir + "/records_ctx" + std::to_string(item.first) + ".bin", std::ios::binary);
    ring.write(reinterpret_cast<const char*>(c.ring.data()), std::streamsize(c.ring.size()));
    for (const std::string& e : c.recon.errors()) std::printf("model: ctx %u: recon: %s\n", item.first, e.c_str());
    std::printf("model: ctx %u: %zu ring bytes, %u output pictures\n", item.first, c.ring.size(), c.pictures);
  }
  return errors ? 1 : 0;
}
