// Records and expected motion for the ntv_mvp testbench
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "../model/records.h"
#include "../model/recon/recon.h"
#include "svdpi.h"

using namespace ntv;

namespace {

// One broadcast word as ntv_bectl sends it
struct BcWord {
  int kind;
  int index;
  int slot;
  int last;
  Word data;
};

// One macroblock as the testbench stages it
struct MbItem {
  std::vector<BcWord> words;
  Word header;  // mb_rec_t as ntv_bectl stages it
  int slot = 0;
  int conceal = CONCEAL_NONE;
  std::array<BlockMotion, 16> blocks{};  // expected, raster order
  std::array<uint8_t, 128> store{};      // expected motion store bytes
  int kind = 0;                          // 1 direct, 2 B_8x8 of bi-predicted 4x4 blocks
  int mb_x = 0;
  int mb_y = 0;
};

// State kept across the pictures of one run, so that B pictures have co-located pictures
struct Run {
  bool field = false;  // every picture a field, top then bottom of one frame
  bool mixed = false;  // each frame coded as a frame or as two fields
  bool mbaff = false;  // every picture an MBAFF frame
  bool second_field = false;
  int frames = 0;
  int width_mbs = 0;
  int height_mbs = 0;
  uint16_t frame_serial = 0;
  int32_t frame_poc = 0;
  std::unique_ptr<Recon> recon;
  std::vector<RefEntry> decoded;        // pictures of the run, newest last
  std::vector<RefEntry> pool;           // other references the lists draw from
  RefEntry intra_entry;                 // an all-intra picture in the last slot
  std::map<int, std::map<uint32_t, std::array<uint8_t, 128>>> memory;  // slot, offset
  std::map<int, std::set<int>> split_pairs;  // field top over a concealed bottom, by serial
};

enum { BC_PIC = 0, BC_SLICE = 1, BC_MB_HEADER = 2, BC_MB_MVD = 3, BC_CONCEAL = 6 };

std::mt19937 rng;
PicRec pic;
Word pic_word;
std::vector<MbItem> items;
Run run;
const int kIntraSlot = 31;
bool col_errors = false;  // every co-located read of the run returns an error response
bool b_conceal = false;   // every slice is B and its last macroblocks are lost
int b_conceal_count = 0;  // temporal concealed macroblocks after a B slice
bool mbaff_direct = true;  // MBAFF pictures have direct macroblocks
int pair_count[3] = {0, 0, 0};  // MBAFF pairs: frame, field, split by a conceal run
int wide_mbs = 0;               // picture width in macroblocks when not zero, two rows or pairs high
bool split_col = false;         // pictures with split pairs may be RefPicList1[0]
int split_col_count = 0;        // direct macroblocks over a field top and a concealed bottom

int pick(int n) { return int(rng() % unsigned(n)); }

int raster_of_block(int b) { return ((b >> 3) & 1) * 8 + ((b >> 1) & 1) * 4 + ((b >> 2) & 1) * 2 + (b & 1); }

void put16(std::array<uint8_t, 128>& s, int at, int v) {
  s[at] = uint8_t(v);
  s[at + 1] = uint8_t(v >> 8);
}

// Expected motion store bytes from the model's blocks and the reference facts
void fill_store(MbItem& item, bool intra, bool field, const SliceRec& slice, const RefEntry* conceal_ref,
                const PicRec& owner, int mb_y) {
  item.store.fill(0);
  for (int k = 0; k < 16; k++) {
    const BlockMotion& b = item.blocks[raster_of_block(k)];
    Mv mv;
    if (b.ref_idx[0] >= 0) mv = b.mv[0];
    else if (b.ref_idx[1] >= 0) mv = b.mv[1];
    put16(item.store, 4 * k, mv.x);
    put16(item.store, 4 * k + 2, mv.y);
  }
  for (int q = 0; q < 4; q++) {
    const BlockMotion& b = item.blocks[(q >> 1) * 8 + (q & 1) * 2];
    if (b.ref_idx[0] < 0 && b.ref_idx[1] < 0) continue;
    int list = b.ref_idx[0] >= 0 ? 0 : 1;
    // A field macroblock of an MBAFF frame refers to one field of an entry
    bool field_mb = owner.mbaff && field && !conceal_ref;
    RefEntry e = conceal_ref ? *conceal_ref : slice.list[list][b.ref_idx[list] >> (field_mb ? 1 : 0)];
    if (field_mb) e.parity = uint8_t(((mb_y & 1) == (b.ref_idx[list] & 1)) ? FIELD_TOP : FIELD_BOTTOM);
    put16(item.store, 64 + 8 * q, e.serial);
    item.store[64 + 8 * q + 2] = uint8_t(b.ref_idx[list]);
    item.store[64 + 8 * q + 3] = uint8_t(list | (e.long_term << 1) | (e.parity << 2) | (1 << 4));
  }
  item.store[96] = uint8_t((intra ? 1 : 0) | (owner.mbaff && field && !conceal_ref ? 2 : 0));
  item.store[97] = owner.structure;
  put16(item.store, 98, owner.serial);
}

// Byte offset of a macroblock's motion in its slot
uint32_t store_offset(const PicRec& p, int mb_x, int mb_y) {
  int page_cols = (p.width_mbs + 1) / 2;
  bool field = p.structure != FIELD_FRAME;
  int row = field ? mb_y : mb_y / 2;
  int place = (field ? (p.structure == FIELD_BOTTOM) : (mb_y & 1)) * 2 + (mb_x & 1);
  return uint32_t((row * page_cols + mb_x / 2) * 2048 + 1536 + 128 * place);
}

RefEntry entry_of(const PicRec& p) {
  RefEntry e;
  e.valid = true;
  e.slot = p.slot;
  e.serial = p.serial;
  e.parity = p.structure;
  e.poc_top = p.poc_top;
  e.poc_bottom = p.poc_bottom;
  return e;
}

// Run an all-intra picture through the model into the last slot
void make_intra_picture() {
  PicRec ip;
  ip.slot = kIntraSlot;
  ip.width_mbs = uint16_t(run.width_mbs);
  ip.height_mbs = uint8_t(run.height_mbs);
  ip.serial = uint16_t(rng());
  ip.chroma_format = 1;
  ip.structure = run.field ? FIELD_TOP : FIELD_FRAME;
  ip.frame_mbs_only = !run.field && !run.mixed;
  run.recon->record(pack_pic(ip));
  SliceRec slice;
  slice.slice_type = SLICE_I;
  slice.structure = ip.structure;
  run.recon->record(pack_slice(slice));
  int rows = run.field ? run.height_mbs / 2 : run.height_mbs;
  for (int a = 0; a < run.width_mbs * rows; a++) {
    MbRec mb;
    mb.mb_addr = uint16_t(a);
    mb.mb_x = uint8_t(a % run.width_mbs);
    mb.mb_y = uint8_t(a / run.width_mbs);
    mb.mb_class = MB_I16X16;
    mb.intra16_mode = 2;
    mb.qp = 26;
    run.recon->record(pack_mb(mb));
    MbItem item;
    fill_store(item, true, false, slice, nullptr, ip, mb.mb_y);
    run.memory[kIntraSlot][store_offset(ip, mb.mb_x, mb.mb_y)] = item.store;
  }
  run.recon->record(pack_end(EndRec()));
  run.intra_entry = entry_of(ip);
}

RefEntry random_entry() {
  RefEntry e;
  e.valid = true;
  e.slot = uint8_t(pick(32));
  e.serial = uint16_t(rng());
  e.parity = uint8_t(pick(3));
  e.long_term = pick(4) == 0;
  e.poc_top = pick(1000);
  e.poc_bottom = e.poc_top + 1;
  return e;
}

void add_words(MbItem& item, int kind, const Record& rec, int slot) {
  for (size_t i = 0; i < rec.size(); i++) {
    int k = kind;
    if (kind == BC_MB_HEADER && i > 0) k = BC_MB_MVD;
    item.words.push_back(BcWord{k, int(i), slot, i + 1 == rec.size(), rec[i]});
  }
}

}  // namespace

extern "C" {

// Build one picture and run the reference model over it; returns its macroblock count.
// Picture 0 of a run starts a new model, and later pictures refer to the earlier ones.
int tb_mvp_setup(int seed, int picture) {
  rng.seed(unsigned(seed) * 7919u + unsigned(picture));
  items.clear();
  if (picture == 0) {
    run = Run();
    run.recon = std::make_unique<Recon>();
    run.mbaff = seed >= 40;
    run.mixed = seed >= 20 && !run.mbaff;
    run.field = !run.mixed && !run.mbaff && seed % 3 == 2;
    run.width_mbs = 2 + pick(12);
    run.height_mbs = (run.field || run.mixed || run.mbaff) ? 2 * (2 + pick(3)) : 2 + pick(5);
    if (wide_mbs != 0) {
      run.width_mbs = wide_mbs;
      run.height_mbs = (run.field || run.mixed || run.mbaff) ? 4 : 2;
    }
    for (int i = 0; i < 6; i++) {
      RefEntry e = random_entry();
      e.parity = run.field ? uint8_t(1 + pick(2)) : uint8_t(FIELD_FRAME);
      e.poc_top = pick(600) - 200;
      e.poc_bottom = e.poc_top + 1;
      run.pool.push_back(e);
    }
    make_intra_picture();
  }
  Recon& recon = *run.recon;
  bool new_frame = !run.second_field;
  bool field_pic = run.field || (run.mixed && (run.second_field || pick(2) == 0)) ||
                   (run.mbaff && (run.second_field || pick(4) == 0));
  run.second_field = field_pic && new_frame;
  if (new_frame) {
    run.frame_serial = uint16_t(rng());
    run.frame_poc = pick(600) - 200;
    run.frames++;
  }
  pic = PicRec();
  pic.slot = uint8_t(1 + (run.frames - 1) % 8);
  pic.width_mbs = uint16_t(run.width_mbs);
  pic.height_mbs = uint8_t(run.height_mbs);
  pic.serial = run.frame_serial;
  pic.poc_top = run.frame_poc;
  pic.poc_bottom = pic.poc_top + 1;
  pic.structure = field_pic ? (new_frame ? FIELD_TOP : FIELD_BOTTOM) : FIELD_FRAME;
  pic.second_field = !new_frame;
  pic.frame_mbs_only = !run.field && !run.mixed && !run.mbaff;
  pic.mbaff = run.mbaff && !field_pic;
  pic.ctx = uint8_t(seed % 16);
  pic.job = uint8_t(pick(16));
  pic.chroma_format = 1;
  Record pic_rec = pack_pic(pic);
  pic_word = pic_rec[0];

  // A new frame overwrites the slot, so it no longer holds a reference
  for (size_t i = 0; new_frame && i < run.decoded.size();) {
    if (run.decoded[i].slot == pic.slot) run.decoded.erase(run.decoded.begin() + long(i));
    else i++;
  }

  std::vector<MbState> result;
  recon.on_picture = [&](const PictureResult& r) { result = r.mbs; };
  recon.record(pic_rec);

  // A decoded picture as a reference of this picture: a field picture refers to a field of a
  // frame, and a frame picture to frames that were coded as frames
  auto as_reference = [&](RefEntry e) {
    if (field_pic && e.parity == FIELD_FRAME) e.parity = uint8_t(1 + pick(2));
    return e;
  };
  std::vector<RefEntry> usable;
  for (const RefEntry& e : run.decoded)
    if (field_pic || e.parity == FIELD_FRAME) usable.push_back(e);

  // A list entry from the pool or from the decoded pictures
  auto list_entry = [&]() {
    if (!usable.empty() && pick(2) == 0) {
      RefEntry e = as_reference(usable[size_t(pick(int(usable.size())))]);
      e.long_term = pick(6) == 0;
      return e;
    }
    RefEntry e = run.pool[size_t(pick(int(run.pool.size())))];
    if (run.mixed || run.mbaff) e.parity = field_pic ? uint8_t(1 + pick(2)) : uint8_t(FIELD_FRAME);
    return e;
  };

  // The intra picture as RefPicList1[0] of this picture
  RefEntry intra_ref = run.intra_entry;
  if (run.mixed && field_pic) intra_ref.parity = FIELD_TOP;

  int total = pic.width_mbs * (field_pic ? pic.height_mbs / 2 : pic.height_mbs);
  int addr = 0;
  int slot = 0;
  int latest_slot = 7;
  int slices = 0;
  SliceRec slice;
  std::vector<SliceRec> slice_of_item;
  std::vector<const RefEntry*> conceal_of_item;
  std::vector<RefEntry> conceal_refs(static_cast<size_t>(total));
  std::vector<int> class_of_item;
  std::vector<int> field_of_item;
  std::vector<int> x_of_item;
  std::vector<int> y_of_item;

  // Macroblock position of an address; MBAFF addresses count the two macroblocks of a pair
  auto position = [&](int a, int& x, int& y) {
    if (!pic.mbaff) {
      x = a % pic.width_mbs;
      y = a / pic.width_mbs;
      return;
    }
    x = (a / 2) % pic.width_mbs;
    y = (a / 2) / pic.width_mbs * 2 + (a & 1);
  };
  int pair_field = 0;
  int pair_unit = pic.mbaff ? 2 : 1;

  // A damaged MBAFF slice can end after the top macroblock of a pair, whose bottom macroblock is
  // then concealed as a frame macroblock. Such a picture is a co-located picture only when
  // split_col is set.
  bool split_pair = false;
  std::set<int> split_here;
  std::vector<MbItem> pending;

  // Slice words go with the next macroblock, which for a slice without macroblocks is another
  // slice's or a concealed one
  std::vector<BcWord> carry;
  auto take_carry = [&](MbItem& item) {
    item.words.insert(item.words.begin(), carry.begin(), carry.end());
    carry.clear();
  };

  // A picture may begin with a lost slice
  int lead = pick(4) == 0 ? (1 + pick(3)) * pair_unit : 0;
  bool slice_cut = false;
  while (addr < total) {
    bool mid_pair = pic.mbaff && (addr & 1) != 0;
    bool conceal_run = (lead > 0) || mid_pair || (slices > 0 && (b_conceal ? slice_cut : pick(6) == 0));
    if (conceal_run) {
      ConcealRec run_rec;
      run_rec.first_mb = uint16_t(addr);
      run_rec.count = uint16_t(std::min(lead > 0 ? lead : (1 + pick(b_conceal ? 6 : 3)) * pair_unit, total - addr));
      if (mid_pair) {
        run_rec.count = uint16_t(std::min(1 + 2 * pick(3), total - addr));
        split_pair = true;
        if (field_of_item.back() != 0) split_here.insert(addr / 2);
        pair_count[2]++;
      }
      run_rec.mode = (!b_conceal && pick(3) == 0) ? CONCEAL_SPATIAL : CONCEAL_TEMPORAL;
      slice_cut = false;
      run_rec.ref_pic = random_entry();
      lead = 0;
      recon.record(pack_conceal(run_rec));
      for (int i = 0; i < run_rec.count; i++) {
        MbItem item;
        ConcealRec one = run_rec;
        one.first_mb = uint16_t(addr);
        one.count = 1;
        take_carry(item);
        add_words(item, BC_CONCEAL, pack_conceal(one), latest_slot);
        MbRec mb;
        int mb_x = 0;
        int mb_y = 0;
        position(addr, mb_x, mb_y);
        mb.mb_addr = uint16_t(addr);
        mb.mb_x = uint8_t(mb_x);
        mb.mb_y = uint8_t(mb_y);
        mb.emap = EMAP_CONCEALED;
        if (run_rec.mode == CONCEAL_TEMPORAL) {
          mb.mb_class = MB_P_SKIP;
          mb.part_pred[0] = PRED_L0;
          if (slices > 0 && slice.slice_type == SLICE_B) b_conceal_count++;
        } else {
          mb.mb_class = MB_I16X16;
          mb.intra16_mode = 2;
        }
        Record hdr = pack_mb(mb);
        item.header = hdr[0];
        item.slot = latest_slot;
        item.conceal = run_rec.mode == CONCEAL_TEMPORAL ? CONCEAL_TEMPORAL : CONCEAL_SPATIAL;
        conceal_refs[size_t(addr)] = run_rec.ref_pic;
        pending.push_back(item);
        slice_of_item.push_back(slice);
        conceal_of_item.push_back(run_rec.mode == CONCEAL_TEMPORAL ? &conceal_refs[size_t(addr)] : nullptr);
        class_of_item.push_back(mb.mb_class);
        field_of_item.push_back(0);
        x_of_item.push_back(mb_x);
        y_of_item.push_back(mb_y);
        addr++;
      }
      continue;
    }

    // A new slice with its own reference lists
    slice = SliceRec();
    slice.slice_num = uint16_t(slices);
    slice.first_mb = uint16_t(addr);
    slice.slice_type = (!b_conceal && pick(3) == 0) ? SLICE_P : SLICE_B;
    slice.num_ref_l0 = uint8_t(1 + pick(4));
    slice.num_ref_l1 = slice.slice_type == SLICE_B ? uint8_t(1 + pick(3)) : 0;
    slice.structure = pic.structure;
    slice.mbaff = pic.mbaff;
    slice.direct_spatial = pick(split_col ? 4 : 2) == 0;
    slice.direct_8x8_inference = !pic.frame_mbs_only || pick(2) == 0;
    for (int l = 0; l < 2; l++)
      for (int i = 0; i < 32; i++) slice.list[l][i] = list_entry();

    // RefPicList1[0] is a decoded picture, a substitute, or one whose motion the slot lacks
    SliceRec model_slice = slice;
    if (slice.slice_type == SLICE_B) {
      int r = pick(16);
      if (usable.empty() || r == 0) {
        slice.list[1][0] = intra_ref;
        slice.list[1][0].valid = usable.empty();
        model_slice.list[1][0] = intra_ref;
      } else {
        RefEntry e = as_reference(usable[size_t(pick(int(usable.size())))]);

        // Field pictures often take a frame as their co-located picture
        std::vector<RefEntry> frames;
        for (const RefEntry& f : usable)
          if (f.parity == FIELD_FRAME) frames.push_back(f);
        if (field_pic && !frames.empty() && pick(2) == 0)
          e = as_reference(frames[size_t(pick(int(frames.size())))]);

        // Split cases mostly take a picture with a field top over a concealed bottom
        std::vector<RefEntry> split;
        for (const RefEntry& f : usable)
          if (split_col && f.parity == FIELD_FRAME && run.split_pairs.count(f.serial) != 0 &&
              !run.split_pairs[f.serial].empty())
            split.push_back(f);
        if (!split.empty() && pick(4) != 0) e = as_reference(split[size_t(pick(int(split.size())))]);
        e.substitute = pick(4) == 0;
        e.errored = e.substitute;
        e.long_term = pick(6) == 0;
        slice.list[1][0] = e;
        model_slice.list[1][0] = e;
        if (r == 1 || col_errors) {
          if (!col_errors) slice.list[1][0].serial ^= 0x5A5A;
          slice.list[1][0].parity = intra_ref.parity;
          model_slice.list[1][0] = slice.list[1][0];
          model_slice.list[1][0].slot = kIntraSlot;
        }
      }
    }
    recon.record(pack_slice(model_slice));
    Record slice_rec = pack_slice(slice);
    slot = slices % 8;
    latest_slot = slot;
    slices++;
    MbItem slice_words;
    add_words(slice_words, BC_SLICE, slice_rec, slot);
    carry.insert(carry.end(), slice_words.words.begin(), slice_words.words.end());
    int length = (pick(10) == 0 ? 0 : 1 + pick(pick(3) == 0 ? 3 : 12)) * pair_unit;
    if (pic.mbaff && length > 0 && pick(split_col ? 2 : 6) == 0) length--;
    for (int n = 0; n < length && addr < total; n++) {
      MbItem item;
      take_carry(item);
      MbRec mb;
      int mb_x = 0;
      int mb_y = 0;
      position(addr, mb_x, mb_y);
      mb.mb_addr = uint16_t(addr);
      mb.mb_x = uint8_t(mb_x);
      mb.mb_y = uint8_t(mb_y);
      mb.qp = 26;
      mb.field = field_pic ? pick(8) != 0 : (pic.frame_mbs_only && pick(8) == 0);

      // Both macroblocks of an MBAFF pair share the field decoding flag
      if (pic.mbaff) {
        if ((addr & 1) == 0) {
          pair_field = pick(2);
          pair_count[pair_field]++;
        }
        mb.field = pair_field != 0;
      }
      int choice = pick(20);
      bool b_slice = slice.slice_type == SLICE_B;
      bool direct_allowed = !pic.mbaff || mbaff_direct;
      auto random_pred = [&]() { return b_slice ? uint8_t(1 + pick(3)) : uint8_t(PRED_L0); };
      if (choice < 3) {
        mb.mb_class = MB_I16X16;
      } else if (choice < 7 && !b_slice) {
        mb.mb_class = MB_P_SKIP;
        mb.part_pred[0] = PRED_L0;
      } else if (choice < 6 && b_slice && direct_allowed) {
        mb.mb_class = MB_B_SKIP;
        item.kind = 1;
      } else if (choice < 8 && b_slice && direct_allowed) {
        mb.mb_class = MB_B_DIRECT;
        item.kind = 1;
      } else {
        mb.mb_class = MB_INTER;
        mb.part = uint8_t(pick(4));
        mb.part_pred[0] = random_pred();
        mb.part_pred[1] = random_pred();
        bool worst = b_slice && choice < 10;
        if (worst) mb.part = PART_8X8;
        for (int q = 0; q < 4; q++) {
          mb.sub_part[q] = worst ? uint8_t(SUB_4X4) : uint8_t(pick(4));
          mb.sub_pred[q] = mb.part != PART_8X8 ? uint8_t(0)
                           : worst ? uint8_t(PRED_BI)
                           : b_slice ? uint8_t(direct_allowed ? pick(4) : 1 + pick(3)) : random_pred();
          if (mb.part == PART_8X8 && b_slice && mb.sub_pred[q] == PRED_DIRECT) item.kind = 1;
          for (int l = 0; l < 2; l++) {
            int count = (l == 0 ? slice.num_ref_l0 : slice.num_ref_l1) * (pic.mbaff && mb.field ? 2 : 1);
            mb.ref_idx[l][q] = count ? uint8_t(pick(count)) : 0;
          }
        }
        if (worst) item.kind = 2;
        if (mb.part != PART_8X8) mb.sub_part = {};
        for (int l = 0; l < 2; l++)
          for (int k = 0; k < 16; k++) {
            int range = pick(4) == 0 ? 4096 : 64;
            mb.mvd[l][k].x = int16_t(pick(2 * range) - range);
            mb.mvd[l][k].y = int16_t(pick(2 * range) - range);
          }
      }
      // Count direct macroblocks whose co-located pair has a field top and a concealed bottom
      if (item.kind == 1 && b_slice && slice.list[1][0].valid) {
        auto split = run.split_pairs.find(slice.list[1][0].serial);
        int pair = field_pic ? mb_y * pic.width_mbs + mb_x : (mb_y / 2) * pic.width_mbs + mb_x;
        if (split != run.split_pairs.end() && split->second.count(pair) != 0) split_col_count++;
      }
      Record rec = pack_mb(mb);
      recon.record(rec);
      add_words(item, BC_MB_HEADER, rec, slot);
      item.header = rec[0];
      item.slot = slot;
      pending.push_back(item);
      slice_of_item.push_back(slice);
      conceal_of_item.push_back(nullptr);
      class_of_item.push_back(mb.mb_class);
      field_of_item.push_back(mb.field);
      x_of_item.push_back(mb_x);
      y_of_item.push_back(mb_y);
      addr++;
    }
    slice_cut = true;
  }
  recon.record(pack_end(EndRec()));

  if (new_frame) run.memory[pic.slot].clear();
  for (size_t i = 0; i < pending.size(); i++) {
    MbItem& item = pending[i];
    int mb_x = x_of_item[i];
    int mb_y = y_of_item[i];
    item.blocks = result[size_t(pic.mbaff ? mb_y * pic.width_mbs + mb_x : int(i))].blocks;
    bool intra = class_of_item[i] <= MB_IPCM;
    fill_store(item, intra, field_of_item[i], slice_of_item[i], conceal_of_item[i], pic, mb_y);
    item.mb_x = mb_x;
    item.mb_y = mb_y;
    run.memory[pic.slot][store_offset(pic, mb_x, mb_y)] = item.store;
    items.push_back(item);
  }
  if (split_pair) run.split_pairs[pic.serial] = split_here;
  if (!split_pair || split_col) run.decoded.push_back(entry_of(pic));

  // In MBAFF runs a field pair is also a frame entry, which MBAFF frames take as co-located
  if (run.mbaff && pic.second_field && !split_pair) {
    RefEntry pair = entry_of(pic);
    pair.parity = FIELD_FRAME;
    run.decoded.push_back(pair);
  }
  if (run.decoded.size() > (run.field || run.mixed || run.mbaff ? 5u : 3u)) run.decoded.erase(run.decoded.begin());
  for (const std::string& e : recon.errors()) {
    if (e.find("usable picture") == std::string::npos && e.find("not in list 0") == std::string::npos)
      std::printf("tb_mvp: model: %s\n", e.c_str());
  }
  return int(items.size());
}

// Byte offset of a macroblock's motion store in the slot
int tb_mvp_store_offset(int mb) {
  const MbItem& item = items[size_t(mb)];
  return int(store_offset(pic, item.mb_x, item.mb_y));
}

// Error responses on every co-located read make the model see an all-intra co-located picture
void tb_mvp_col_errors(int enable) { col_errors = enable != 0; }

// Cut every slice of a B picture short, as a damaged stream does, and count what follows
void tb_mvp_b_conceal(int enable) { b_conceal = enable != 0; }
int tb_mvp_b_conceal_count() { return b_conceal_count; }

// Direct macroblocks in MBAFF pictures, on by default
void tb_mvp_mbaff_direct(int enable) { mbaff_direct = enable != 0; }

// Fix the picture width of the next run
void tb_mvp_wide(int width_mbs) { wide_mbs = width_mbs; }

// Let pictures with split pairs be co-located pictures, and count direct macroblocks over them
void tb_mvp_split_col(int enable) { split_col = enable != 0; }
int tb_mvp_split_col_count() { return split_col_count; }

// MBAFF pairs of one kind: 0 frame, 1 field, 2 split by a conceal run
int tb_mvp_pair_count(int kind) { return pair_count[kind]; }

// Structure of the run: 0 frames, 1 fields, 2 frames and field pairs, 3 MBAFF frames
int tb_mvp_run_kind() { return run.mbaff ? 3 : (run.mixed ? 2 : (run.field ? 1 : 0)); }

// Kind of a macroblock for the cycle counts
int tb_mvp_kind(int mb) { return items[size_t(mb)].kind; }

// One 32-byte beat of slot memory as the earlier pictures left it
void tb_mvp_col_beat(int slot, int offset, svBitVecVal* data) {
  std::array<uint8_t, 128> block{};
  auto found = run.memory.find(slot);
  if (found != run.memory.end()) {
    auto mb = found->second.find(uint32_t(offset) & ~127u);
    if (mb != found->second.end()) block = mb->second;
  }
  int at = offset & 127;
  for (int k = 0; k < 8; k++) {
    uint32_t v = 0;
    for (int b = 0; b < 4; b++) v |= uint32_t(block[size_t(at + 4 * k + b)]) << (8 * b);
    data[k] = v;
  }
}

void tb_mvp_pic(svBitVecVal* word) {
  for (int i = 0; i < 8; i++) word[i] = svBitVecVal(pic_word.get(32 * i, 32));
}

int tb_mvp_word_count(int mb) { return int(items[size_t(mb)].words.size()); }

void tb_mvp_word(int mb, int i, int* kind, int* index, int* slot, int* last, svBitVecVal* data) {
  const BcWord& w = items[size_t(mb)].words[size_t(i)];
  *kind = w.kind;
  *index = w.index;
  *slot = w.slot;
  *last = w.last;
  for (int k = 0; k < 8; k++) data[k] = svBitVecVal(w.data.get(32 * k, 32));
}

void tb_mvp_ctrl(int mb, svBitVecVal* header, int* slot, int* conceal) {
  const MbItem& item = items[size_t(mb)];
  for (int k = 0; k < 8; k++) header[k] = svBitVecVal(item.header.get(32 * k, 32));
  *slot = item.slot;
  *conceal = item.conceal;
}

// Expected motion of one 4x4 block in luma4x4BlkIdx order
void tb_mvp_expect(int mb, int block, int* flags, int* ref0, int* ref1, int* mv0, int* mv1) {
  const BlockMotion& b = items[size_t(mb)].blocks[raster_of_block(block)];
  *flags = (b.ref_idx[0] >= 0 ? 1 : 0) | (b.ref_idx[1] >= 0 ? 2 : 0);
  *ref0 = b.ref_idx[0] >= 0 ? b.ref_idx[0] : 0;
  *ref1 = b.ref_idx[1] >= 0 ? b.ref_idx[1] : 0;
  *mv0 = b.ref_idx[0] >= 0 ? int((uint32_t(uint16_t(b.mv[0].y)) << 16) | uint16_t(b.mv[0].x)) : 0;
  *mv1 = b.ref_idx[1] >= 0 ? int((uint32_t(uint16_t(b.mv[1].y)) << 16) | uint16_t(b.mv[1].x)) : 0;
}

// Expected 32-byte beat of the motion store
void tb_mvp_store(int mb, int beat, svBitVecVal* data) {
  const MbItem& item = items[size_t(mb)];
  for (int k = 0; k < 8; k++) {
    uint32_t v = 0;
    for (int b = 0; b < 4; b++) v |= uint32_t(item.store[size_t(32 * beat + 4 * k + b)]) << (8 * b);
    data[k] = v;
  }
}

}
