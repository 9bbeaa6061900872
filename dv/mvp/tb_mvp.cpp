// Records and expected motion for the ntv_mvp testbench
#include <cstdint>
#include <cstdio>
#include <random>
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
};

enum { BC_PIC = 0, BC_SLICE = 1, BC_MB_HEADER = 2, BC_MB_MVD = 3, BC_CONCEAL = 6 };

std::mt19937 rng;
PicRec pic;
Word pic_word;
std::vector<MbItem> items;

int pick(int n) { return int(rng() % unsigned(n)); }

int raster_of_block(int b) { return ((b >> 3) & 1) * 8 + ((b >> 1) & 1) * 4 + ((b >> 2) & 1) * 2 + (b & 1); }

void put16(std::array<uint8_t, 128>& s, int at, int v) {
  s[at] = uint8_t(v);
  s[at + 1] = uint8_t(v >> 8);
}

// Expected motion store bytes from the model's blocks and the reference facts
void fill_store(MbItem& item, bool intra, bool field, const SliceRec& slice, const RefEntry* conceal_ref) {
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
    const RefEntry& e = conceal_ref ? *conceal_ref : slice.list[list][b.ref_idx[list]];
    put16(item.store, 64 + 8 * q, e.serial);
    item.store[64 + 8 * q + 2] = uint8_t(b.ref_idx[list]);
    item.store[64 + 8 * q + 3] = uint8_t(list | (e.long_term << 1) | (e.parity << 2) | (1 << 4));
  }
  item.store[96] = uint8_t((intra ? 1 : 0) | (field ? 2 : 0));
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

// Build one picture and run the reference model over it; returns its macroblock count
int tb_mvp_setup(int seed, int picture) {
  rng.seed(unsigned(seed) * 7919u + unsigned(picture));
  items.clear();
  pic = PicRec();
  pic.slot = uint8_t(pick(18));
  pic.width_mbs = uint16_t(2 + pick(12));
  pic.height_mbs = uint8_t(2 + pick(5));
  pic.serial = uint16_t(rng());
  pic.ctx = uint8_t(pick(16));
  pic.job = uint8_t(pick(16));
  pic.chroma_format = 1;
  Record pic_rec = pack_pic(pic);
  pic_word = pic_rec[0];

  Recon recon;
  std::vector<MbState> result;
  recon.on_picture = [&](const PictureResult& r) { result = r.mbs; };
  recon.record(pic_rec);

  int total = pic.width_mbs * pic.height_mbs;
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
  std::vector<MbItem> pending;

  // A picture may begin with a lost slice
  int lead = pick(4) == 0 ? 1 + pick(3) : 0;
  while (addr < total) {
    bool conceal_run = (lead > 0) || (slices > 0 && pick(6) == 0);
    if (conceal_run) {
      ConcealRec run;
      run.first_mb = uint16_t(addr);
      run.count = uint16_t(std::min(lead > 0 ? lead : 1 + pick(3), total - addr));
      run.mode = pick(3) == 0 ? CONCEAL_SPATIAL : CONCEAL_TEMPORAL;
      run.ref_pic = random_entry();
      lead = 0;
      recon.record(pack_conceal(run));
      for (int i = 0; i < run.count; i++) {
        MbItem item;
        ConcealRec one = run;
        one.first_mb = uint16_t(addr);
        one.count = 1;
        add_words(item, BC_CONCEAL, pack_conceal(one), latest_slot);
        MbRec mb;
        mb.mb_addr = uint16_t(addr);
        mb.mb_x = uint8_t(addr % pic.width_mbs);
        mb.mb_y = uint8_t(addr / pic.width_mbs);
        mb.emap = EMAP_CONCEALED;
        if (run.mode == CONCEAL_TEMPORAL) {
          mb.mb_class = MB_P_SKIP;
          mb.part_pred[0] = PRED_L0;
        } else {
          mb.mb_class = MB_I16X16;
          mb.intra16_mode = 2;
        }
        Record hdr = pack_mb(mb);
        item.header = hdr[0];
        item.slot = latest_slot;
        item.conceal = run.mode == CONCEAL_TEMPORAL ? CONCEAL_TEMPORAL : CONCEAL_SPATIAL;
        conceal_refs[size_t(addr)] = run.ref_pic;
        pending.push_back(item);
        slice_of_item.push_back(slice);
        conceal_of_item.push_back(run.mode == CONCEAL_TEMPORAL ? &conceal_refs[size_t(addr)] : nullptr);
        class_of_item.push_back(mb.mb_class);
        field_of_item.push_back(0);
        addr++;
      }
      continue;
    }

    // A new slice with its own reference lists
    slice = SliceRec();
    slice.slice_num = uint16_t(slices);
    slice.first_mb = uint16_t(addr);
    slice.slice_type = pick(3) == 0 ? SLICE_B : SLICE_P;
    slice.num_ref_l0 = uint8_t(1 + pick(4));
    slice.num_ref_l1 = slice.slice_type == SLICE_B ? uint8_t(1 + pick(3)) : 0;
    for (int l = 0; l < 2; l++)
      for (int i = 0; i < 32; i++) slice.list[l][i] = random_entry();
    Record slice_rec = pack_slice(slice);
    recon.record(slice_rec);
    slot = slices % 8;
    latest_slot = slot;
    slices++;
    bool first_of_slice = true;
    int length = 1 + pick(pick(3) == 0 ? 3 : 12);
    for (int n = 0; n < length && addr < total; n++) {
      MbItem item;
      if (first_of_slice) add_words(item, BC_SLICE, slice_rec, slot);
      first_of_slice = false;
      MbRec mb;
      mb.mb_addr = uint16_t(addr);
      mb.mb_x = uint8_t(addr % pic.width_mbs);
      mb.mb_y = uint8_t(addr / pic.width_mbs);
      mb.qp = 26;
      mb.field = pick(8) == 0;
      int choice = pick(10);
      bool b_slice = slice.slice_type == SLICE_B;
      auto random_pred = [&]() { return b_slice ? uint8_t(1 + pick(3)) : uint8_t(PRED_L0); };
      if (choice < 2) {
        mb.mb_class = MB_I16X16;
      } else if (choice < 4 && !b_slice) {
        mb.mb_class = MB_P_SKIP;
        mb.part_pred[0] = PRED_L0;
      } else {
        mb.mb_class = MB_INTER;
        mb.part = uint8_t(pick(4));
        mb.part_pred[0] = random_pred();
        mb.part_pred[1] = random_pred();
        for (int q = 0; q < 4; q++) {
          mb.sub_part[q] = uint8_t(pick(4));
          mb.sub_pred[q] = mb.part == PART_8X8 ? random_pred() : uint8_t(0);
          for (int l = 0; l < 2; l++) {
            int count = l == 0 ? slice.num_ref_l0 : slice.num_ref_l1;
            mb.ref_idx[l][q] = count ? uint8_t(pick(count)) : 0;
          }
        }
        if (mb.part != PART_8X8) mb.sub_part = {};
        for (int l = 0; l < 2; l++)
          for (int k = 0; k < 16; k++) {
            int range = pick(4) == 0 ? 4096 : 64;
            mb.mvd[l][k].x = int16_t(pick(2 * range) - range);
            mb.mvd[l][k].y = int16_t(pick(2 * range) - range);
          }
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
      addr++;
    }
  }
  recon.record(pack_end(EndRec()));

  for (size_t i = 0; i < pending.size(); i++) {
    MbItem& item = pending[i];
    item.blocks = result[i].blocks;
    bool intra = class_of_item[i] <= MB_IPCM;
    fill_store(item, intra, field_of_item[i], slice_of_item[i], conceal_of_item[i]);
    items.push_back(item);
  }
  for (const std::string& e : recon.errors()) {
    if (e.find("usable picture") == std::string::npos) std::printf("tb_mvp: model: %s\n", e.c_str());
  }
  return int(items.size());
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
