// Independent allocation job, written from the allocation document

#include "tb_spec_alloc.h"

#include <algorithm>
#include <set>

namespace tb {

namespace {

struct Member {
  uint32_t tag;
  int lane;
  uint64_t want;
  uint64_t weight;
  uint64_t recip;
  int64_t credit;
  uint64_t grant = 0;
  int64_t new_credit = 0;
};

uint64_t log2_floor(uint64_t x) { return 63 - static_cast<uint64_t>(__builtin_clzll(x)); }

uint64_t bit_length(uint64_t x) { return x ? log2_floor(x) + 1 : 0; }

uint64_t edge_of(int b) {
  const uint64_t e = static_cast<uint64_t>(b + 8) >> 1;
  const uint64_t m = static_cast<uint64_t>(b + 8) & 1;
  return (1ULL << e) + m * (1ULL << (e - 1));
}

uint64_t wire(uint64_t x, bool fec) { return fec ? x + 8 * ((x + 53) / 54) : x; }

uint64_t payload(int64_t w, bool fec) {
  if (!fec) return w > 0 ? static_cast<uint64_t>(w) : 0;
  const int64_t p = w - 8 * ((w + 61) / 62);
  return p > 0 ? static_cast<uint64_t>(p) : 0;
}

// One fill over its members, in step order
void fill(std::vector<Member>& members, uint64_t capacity) {
  uint64_t want_sum = 0;
  for (const Member& m : members) want_sum += m.want;
  if (want_sum <= capacity) {
    for (Member& m : members) {
      m.grant = m.want;
      m.new_credit = 0;
    }
    return;
  }

  // Level for the whole capacity
  const uint64_t level_capacity = capacity;

  // Histogram of the scaled want levels
  uint64_t hw[64] = {};
  uint64_t hf[64] = {};
  uint64_t ftot = 0;
  std::vector<int> bins(members.size());
  std::vector<uint64_t> levels(members.size());
  for (size_t i = 0; i < members.size(); ++i) {
    const uint64_t t = members[i].want * members[i].recip;
    const uint64_t e = log2_floor(t);
    const uint64_t m = (t >> (e - 1)) & 1;
    bins[i] = std::min<int>(63, static_cast<int>(2 * e) - 8 + static_cast<int>(m));
    levels[i] = t;
    hw[bins[i]] += members[i].want;
    hf[bins[i]] += members[i].weight;
    ftot += members[i].weight;
  }

  // Bin scan
  int best = -1;
  uint64_t wb_best = 0;
  uint64_t fa_best = 0;
  for (int b = 0; b < 64; ++b) {
    uint64_t wb = 0;
    uint64_t fbelow = 0;
    for (int j = 0; j < b; ++j) {
      wb += hw[j];
      fbelow += hf[j];
    }
    const uint64_t fa = ftot - fbelow;
    if (wb + ((edge_of(b) * fa) >> 17) <= level_capacity) {
      best = b;
      wb_best = wb;
      fa_best = fa;
    }
  }
  uint64_t wsat = 0;
  uint64_t fabove = ftot;
  if (best >= 0 && best < 10) {
    wsat = wb_best;
    fabove = fa_best;
  } else if (best >= 10) {
    // Refine inside the bin
    const uint64_t e = static_cast<uint64_t>(best + 8) >> 1;
    uint64_t sw[64] = {};
    uint64_t sf[64] = {};
    for (size_t i = 0; i < members.size(); ++i) {
      if (bins[i] != best) continue;
      const uint64_t k = (levels[i] - edge_of(best)) >> (e - 7);
      sw[std::min<uint64_t>(k, 63)] += members[i].want;
      sf[std::min<uint64_t>(k, 63)] += members[i].weight;
    }
    for (int k = 0; k < 64; ++k) {
      uint64_t ws = wb_best;
      uint64_t fs = fa_best;
      for (int j = 0; j < k; ++j) {
        ws += sw[j];
        fs -= sf[j];
      }
      const uint64_t level = edge_of(best) + static_cast<uint64_t>(k) * (1ULL << (e - 7));
      if (ws + ((level * fs) >> 17) <= level_capacity) {
        wsat = ws;
        fabove = fs;
      }
    }
  }
  if (fabove == 0) {
    for (Member& m : members) {
      m.grant = m.want;
      m.new_credit = 0;
    }
    return;
  }

  // First level, then the level of the members that the first level leaves open
  auto level_of = [](uint64_t x, uint64_t weight, uint64_t& q) {
    const uint64_t z = log2_floor(weight);
    const uint64_t r = (1ULL << (z + 17)) / weight;
    const uint64_t l24 = static_cast<uint64_t>(((static_cast<unsigned __int128>(x) * r) << 8) >> (z + 1));
    q = bit_length(l24) > 16 ? bit_length(l24) - 16 : 0;
    return l24 >> q;
  };
  uint64_t q = 0;
  uint64_t lm = level_of(level_capacity - wsat, fabove, q);
  uint64_t wfull = 0;
  uint64_t fopen = 0;
  for (const Member& m : members) {
    const bool full = m.want <= (((lm * m.weight) << q) >> 24);
    wfull += full ? m.want : 0;
    fopen += full ? 0 : m.weight;
  }
  lm = level_of(capacity - wfull, fopen, q);

  // Floor grants and ranks
  std::vector<uint64_t> floor(members.size());
  std::vector<int64_t> owed(members.size());
  std::vector<int> rank(members.size(), -1);
  uint64_t floors = 0;
  uint64_t ranked[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint64_t ranked_late[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  std::vector<bool> late(members.size(), false);
  int64_t highest[2] = {-1, -1};
  for (size_t i = 0; i < members.size(); ++i) {
    const uint64_t s = (lm * members[i].weight) << q;
    const uint64_t fl = s >> 24;
    owed[i] = members[i].credit + static_cast<int64_t>((s >> 16) & 255);
    floor[i] = std::min<uint64_t>(fl, members[i].want);
    floors += floor[i];
    if (members[i].want > fl) {
      // Rank by quarter words owed from half a word up, 1.75 words and more in rank 0
      if (owed[i] < 0) {
        rank[i] = 7;
      } else if (owed[i] < 128) {
        rank[i] = 6;
      } else {
        rank[i] = 7 - static_cast<int>(std::min<int64_t>(owed[i] / 64, 7));
      }
      ++ranked[rank[i]];

      // Late once its pipeline has passed an open member at a higher position
      const int lane = members[i].lane;
      const int64_t position = static_cast<int64_t>((members[i].tag & 0x3FF) >> 1);
      late[i] = rank[i] < 7 && position < highest[lane];
      if (late[i]) ++ranked_late[rank[i]];
      highest[lane] = std::max(highest[lane], position);
    }
  }

  // Spare words by rank, the late members of each rank first, then one pass in step order
  const uint64_t spare = capacity - floors;
  uint64_t words[8];
  uint64_t early_words[8];
  uint64_t unspent = spare;
  for (int r = 0; r < 8; ++r) {
    words[r] = r < 7 ? std::min(unspent, ranked[r]) : unspent;
    unspent -= words[r];
    early_words[r] = words[r] > ranked_late[r] ? words[r] - ranked_late[r] : 0;
  }
  for (size_t i = 0; i < members.size(); ++i) {
    Member& m = members[i];
    if (rank[i] < 0) {
      m.grant = m.want;
      m.new_credit = 0;
      continue;
    }
    int64_t credit = owed[i];
    m.grant = floor[i];
    if (late[i] ? words[rank[i]] > 0 : early_words[rank[i]] > 0) {
      if (!late[i]) --early_words[rank[i]];
      --words[rank[i]];
      ++m.grant;
      credit -= 256;
    }
    m.new_credit = std::max<int64_t>(-512, std::min<int64_t>(511, credit));
  }
}

}  // namespace

SpecJob spec_job(const std::vector<gd::GatherItem>& lane0, const std::vector<gd::GatherItem>& lane1,
                 const gd::PortCfg& cfg, uint8_t poll_size, int64_t calendar_words) {
  SpecJob job;
  const int n = cfg.frames();
  uint64_t spare = 0;
  for (int i = 0; i < 3; ++i) {
    spare = std::max<uint64_t>(spare, cfg.profile[i].guard + cfg.profile[i].preamble +
                                          16ULL * cfg.profile[i].fec);
  }

  // Parts of every work item, in step order
  struct Item {
    const gd::GatherItem* item;
    uint64_t fx, a, fw, poll;
    bool fec;
    int lane;
  };
  std::vector<Item> items;
  for (size_t step = 0; step < std::max(lane0.size(), lane1.size()); ++step) {
    for (int lane = 0; lane < 2; ++lane) {
      const std::vector<gd::GatherItem>& list = lane == 0 ? lane0 : lane1;
      if (step >= list.size()) continue;
      const gd::GatherItem& g = list[step];
      Item it;
      it.item = &g;
      it.lane = lane;
      const uint64_t d = std::min<uint64_t>(g.demand, (1u << 19) - 1);
      it.fx = g.fixed;
      it.a = std::min<uint64_t>(d > it.fx ? d - it.fx : 0, g.assured);
      const uint64_t room = g.maximum - g.fixed - g.assured;
      it.fw = g.elig ? std::min<uint64_t>(d > it.fx + it.a ? d - it.fx - it.a : 0, room) : 0;
      it.poll = (g.poll_pending && it.fx + it.a + it.fw == 0) ? std::min<uint64_t>(poll_size, g.maximum) : 0;
      it.fec = cfg.profile[g.profile].fec;
      if (it.fx + it.a + it.fw + it.poll == 0) continue;
      items.push_back(it);
    }
  }

  // Capacity of the cycle and the guaranteed words
  std::set<int> onus;
  int64_t overhead = 0;
  for (const Item& it : items) {
    if (onus.insert(it.item->onu).second) {
      overhead += cfg.profile[it.item->profile].guard + cfg.profile[it.item->profile].preamble;
    }
    job.guaranteed += static_cast<int64_t>(wire(it.fx, it.fec) + wire(it.a, it.fec) + wire(it.poll, it.fec));
  }
  job.capacity = std::max<int64_t>(0, static_cast<int64_t>(n) * cfg.frame_words() - calendar_words - overhead -
                                          static_cast<int64_t>(n - 1) * static_cast<int64_t>(spare));
  job.overcommit = job.guaranteed > job.capacity;
  uint64_t fill_capacity = job.overcommit ? 0 : static_cast<uint64_t>(job.capacity - job.guaranteed);

  // Non-assured fill, then best effort with what it left
  std::map<const gd::GatherItem*, uint64_t> grants;
  for (uint8_t elig = 1; elig <= 2; ++elig) {
    std::vector<Member> members;
    for (const Item& it : items) {
      if (it.item->elig != elig || it.fw == 0) continue;
      Member m;
      m.tag = (static_cast<uint32_t>(it.item->gen) << 10) | it.item->index;
      m.lane = it.lane;
      m.want = wire(it.fw, it.fec);
      m.weight = it.item->weight;
      m.recip = it.item->weight ? (1u << 17) / it.item->weight : 0;
      m.credit = (it.item->credit & 0x200) ? static_cast<int64_t>(it.item->credit & 0x3FF) - 1024
                                           : static_cast<int64_t>(it.item->credit & 0x3FF);
      members.push_back(m);
    }
    fill(members, fill_capacity);
    uint64_t used = 0;
    size_t k = 0;
    for (const Item& it : items) {
      if (it.item->elig != elig || it.fw == 0) continue;
      grants[it.item] = members[k].grant;
      job.credit[members[k].tag] = static_cast<uint32_t>(members[k].new_credit & 0x3FF);
      used += members[k].grant;
      ++k;
    }
    fill_capacity -= std::min(fill_capacity, used);
  }

  // Payload of every grant record
  for (const Item& it : items) {
    const uint32_t tag = (static_cast<uint32_t>(it.item->gen) << 10) | it.item->index;
    const auto g = grants.find(it.item);
    const uint64_t fill_payload = g == grants.end() ? 0 : payload(static_cast<int64_t>(g->second), it.fec);
    job.payload[tag] = it.fx + it.a + it.poll + fill_payload;
  }
  return job;
}

}  // namespace tb
