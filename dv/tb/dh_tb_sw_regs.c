/* EVENT LOG OF THE TESTBENCH */
/* These routines live in the probe instance, so every call switches to the
   scope that the probe registered at time zero. */
extern void tb_regs_log(int on);
extern long long tb_regs_edge(void);
extern long long tb_regs_access(int *write, int *addr, int *err, int *waits);
extern int tb_regs_beats(int chan);
extern long long tb_regs_beat_edge(int chan, int index);
extern int tb_regs_packets(int chan);
extern long long tb_regs_packet_edge(int chan, int index);
extern int tb_regs_restarts(int chan);
extern long long tb_regs_restart_edge(int chan, int index);
extern int tb_regs_irq_changes(void);
extern long long tb_regs_irq_change(int index, int *level);
extern void tb_regs_log_decisions(int mask);
extern int tb_regs_decisions(int chan);
extern long long tb_regs_decision(int chan, int index, int *epoch, int *slicer_re, int *slicer_im, int *re, int *im);
extern long long tb_regs_digest(int chan, int step, unsigned long long *hash);
extern int tb_regs_decision_held(int chan, int index);

static svScope regs_scope;

void dh_tb_regs_scope(void) { regs_scope = svGetScope(); }

#define IN_REGS(type, call)                    \
  do {                                         \
    svScope saved = svSetScope(regs_scope);    \
    type = call;                               \
    svSetScope(saved);                         \
  } while (0)
#define IN_REGS_VOID(call)                     \
  do {                                         \
    svScope saved = svSetScope(regs_scope);    \
    call;                                      \
    svSetScope(saved);                         \
  } while (0)

static void log_events(int on) { IN_REGS_VOID(tb_regs_log(on)); }
static long long last_access(int *write, int *addr, int *err, int *waits) {
  long long edge;
  IN_REGS(edge, tb_regs_access(write, addr, err, waits));
  return edge;
}
static int beats_logged(int chan) {
  int n;
  IN_REGS(n, tb_regs_beats(chan));
  return n;
}
static long long beat_edge(int chan, int index) {
  long long edge;
  IN_REGS(edge, tb_regs_beat_edge(chan, index));
  return edge;
}
static int packets_logged(int chan) {
  int n;
  IN_REGS(n, tb_regs_packets(chan));
  return n;
}
static long long packet_edge(int chan, int index) {
  long long edge;
  IN_REGS(edge, tb_regs_packet_edge(chan, index));
  return edge;
}
static int restarts_logged(int chan) {
  int n;
  IN_REGS(n, tb_regs_restarts(chan));
  return n;
}
static long long restart_edge(int chan, int index) {
  long long edge;
  IN_REGS(edge, tb_regs_restart_edge(chan, index));
  return edge;
}
static int irq_changes(void) {
  int n;
  IN_REGS(n, tb_regs_irq_changes());
  return n;
}
static long long irq_change(int index, int *level) {
  long long edge;
  IN_REGS(edge, tb_regs_irq_change(index, level));
  return edge;
}
static void log_decisions(int mask) { IN_REGS_VOID(tb_regs_log_decisions(mask)); }
static int decisions_logged(int chan) {
  int n;
  IN_REGS(n, tb_regs_decisions(chan));
  return n;
}
static long long decision(int chan, int index, int *epoch, int *slicer_re, int *slicer_im, int *re, int *im) {
  long long edge;
  IN_REGS(edge, tb_regs_decision(chan, index, epoch, slicer_re, slicer_im, re, im));
  return edge;
}
static int decision_held(int chan, int index) {
  int held;
  IN_REGS(held, tb_regs_decision_held(chan, index));
  return held;
}
/* Decisions of the channel since reset; hash gets the digest after step x 8,192 of them, 0 if not reached. */
static long long decision_digest(int chan, int step, unsigned long long *hash) {
  long long count;
  IN_REGS(count, tb_regs_digest(chan, step, hash));
  return count;
}
static long long edge_now(void) {
  long long edge;
  IN_REGS(edge, tb_regs_edge());
  return edge;
}

#ifdef DH_SW_COROUTINE
/* The testbench's request loop runs each timed access as its own request. */
static unsigned regs_access_at(long long edge, int write, unsigned addr, unsigned data, int strobe, int *err) {
  req_edge = edge;
  req_write = write;
  req_strobe = strobe;
  sw_yield(REQ_ACCESS_AT, (int)addr, (int)data);
  *err = req_err;
  return (unsigned)req_data;
}

static unsigned regs_reset_access(int cycles, int write, unsigned addr, unsigned data, int *err) {
  req_write = write;
  req_offset = cycles;
  sw_yield(REQ_RESET_ACCESS, (int)addr, (int)data);
  *err = req_err;
  return (unsigned)req_data;
}
#else
extern void tb_regs_access_at(long long target, int write, int addr, int data, int strobe, int *rdata, int *err);
extern void tb_regs_reset_access(int cycles, int write, int addr, int data, int *rdata, int *err);

static unsigned regs_access_at(long long edge, int write, unsigned addr, unsigned data, int strobe, int *err) {
  int rdata = 0;
  IN_REGS_VOID(tb_regs_access_at(edge, write, (int)addr, (int)data, strobe, &rdata, err));
  return (unsigned)rdata;
}

static unsigned regs_reset_access(int cycles, int write, unsigned addr, unsigned data, int *err) {
  int rdata;
  IN_REGS_VOID(tb_regs_reset_access(cycles, write, (int)addr, (int)data, &rdata, err));
  return (unsigned)rdata;
}
#endif

/* An access whose access phase must end at the given edge. */
static unsigned access_at(long long edge, int write, unsigned addr, unsigned data, int strobe) {
  int err, was_write, where, waits;
  unsigned value = regs_access_at(edge, write, addr, data, strobe, &err);
  long long done = last_access(&was_write, &where, &err, &waits);
  SW_CHECK(done == edge && was_write == write && (unsigned)where == addr,
           "access to 0x%04x meant for edge %lld ended at %lld", addr, edge, done);
  SW_CHECK(!err, "access to 0x%04x at edge %lld got PSLVERR", addr, edge);
  return value;
}

static void write_at(long long edge, unsigned addr, unsigned data, int strobe) { access_at(edge, 1, addr, data, strobe); }

static unsigned read_at(long long edge, unsigned addr) { return access_at(edge, 0, addr, 0, 0xF); }

static int access_waits(void) {
  int write, addr, err, waits;
  last_access(&write, &addr, &err, &waits);
  return waits;
}

/* An access whose access phase ends offset edges after the next event of
   the kind on the channel; returns the event's edge. */
enum { EVENT_BEAT, EVENT_TLAST, EVENT_RESTART, EVENT_DECISION };

extern void tb_regs_skip(int count);

/* Matching events that the next access_after lets pass first */
static void skip_events(int count) { IN_REGS_VOID(tb_regs_skip(count)); }

#ifdef DH_SW_COROUTINE
static long long regs_access_after(int kind, int chan, int offset, int write, unsigned addr, unsigned data, int strobe,
                                   unsigned *rdata, int *err) {
  req_event = kind;
  req_chan = chan;
  req_offset = offset;
  req_write = write;
  req_strobe = strobe;
  sw_yield(REQ_ACCESS_AFTER, (int)addr, (int)data);
  *rdata = (unsigned)req_data;
  *err = req_err;
  return req_edge;
}
#else
extern void tb_regs_access_after(int kind, int chan, int offset, int write, int addr, int data, int strobe,
                                 long long *event_edge, int *rdata, int *err);

static long long regs_access_after(int kind, int chan, int offset, int write, unsigned addr, unsigned data, int strobe,
                                   unsigned *rdata, int *err) {
  long long edge;
  int value = 0;
  IN_REGS_VOID(tb_regs_access_after(kind, chan, offset, write, (int)addr, (int)data, strobe, &edge, &value, err));
  *rdata = (unsigned)value;
  return edge;
}
#endif

static long long access_after(int kind, int chan, int offset, int write, unsigned addr, unsigned data, int strobe,
                              unsigned *rdata) {
  int err, was_write, where, waits;
  unsigned value;
  long long edge = regs_access_after(kind, chan, offset, write, addr, data, strobe, &value, &err);
  long long done = last_access(&was_write, &where, &err, &waits);
  SW_CHECK(done == edge + offset && was_write == write && (unsigned)where == addr,
           "access to 0x%04x meant for edge %lld ended at %lld", addr, edge + offset, done);
  SW_CHECK(!err, "access to 0x%04x at edge %lld got PSLVERR", addr, done);
  if (rdata) *rdata = value;
  return edge;
}

/* REGISTER MAP */
typedef struct {
  const char *name;
  unsigned offset;
  unsigned access;
  unsigned reset;
  unsigned rw_mask; /* bits that read back as written */
} reg_desc_t;

#define REG(name, rw) {#name, DH_##name, DH_##name##_ACCESS, DH_##name##_RESET, rw}
#define CH_REG(name, rw) {#name, DH_CH_##name##_OFS, DH_CH_##name##_ACCESS, DH_CH_##name##_RESET, rw}
#define CH_CNT(name) {#name, DH_CH_##name##_OFS, DH_CH_CNT_ACCESS, DH_CH_CNT_RESET, 0}

static const reg_desc_t global_regs[] = {
    REG(ID, 0),
    {"CONFIG", DH_CONFIG, DH_CONFIG_ACCESS, 0, 0}, /* reset from the build */
    REG(SNAPSHOT, 0),
    REG(IRQ_SUMMARY, 0),
    REG(CAPTURE_CTRL, DH_CAPTURE_CTRL_RW_MASK),
    REG(CAPTURE_STATUS, 0),
};

static const reg_desc_t channel_regs[] = {
    CH_REG(CTRL, DH_CH_CTRL_RW_MASK),
    CH_REG(MODE, DH_CH_MODE_RW_MASK),
    CH_REG(RATIO, DH_CH_RATIO_RW_MASK),
    CH_REG(ACTIVE_MODE, 0),
    CH_REG(ACTIVE_RATIO, 0),
    CH_REG(CARRIER_FREQ, DH_CH_CARRIER_FREQ_RW_MASK),
    CH_REG(AGC, DH_CH_AGC_RW_MASK),
    CH_REG(FSYNC, DH_CH_FSYNC_RW_MASK),
    CH_REG(CREDIT, DH_CH_CREDIT_RW_MASK),
    CH_REG(LOOPCTL, DH_CH_LOOPCTL_RW_MASK),
    CH_REG(TIMING_GAIN_ACQ, DH_GAIN_RW_MASK),
    CH_REG(TIMING_GAIN_TRK, DH_GAIN_RW_MASK),
    CH_REG(CARRIER_GAIN_ACQ, DH_GAIN_RW_MASK),
    CH_REG(CARRIER_GAIN_TRK, DH_GAIN_RW_MASK),
    CH_REG(EQ_STEP, DH_CH_EQ_STEP_RW_MASK),
    CH_REG(EQ_THRESH, DH_CH_EQ_THRESH_RW_MASK),
    CH_REG(LOS_THRESH, DH_CH_LOS_THRESH_RW_MASK),
    CH_REG(MER_WINDOW, DH_CH_MER_WINDOW_RW_MASK),
    /* offsets and reset values from the register map and the equalizer note */
    {"PHASE_GAIN_WIDE", 0x048u, DH_ACC_RW, 0x0D070706u, DH_GAIN_RW_MASK},   /* KP 6 x 2^-7, KI 7 x 2^-13 */
    {"PHASE_GAIN_NARROW", 0x04Cu, DH_ACC_RW, 0x130C0A08u, DH_GAIN_RW_MASK}, /* KP 8 x 2^-10, KI 12 x 2^-19 */
    {"PHASE_OFFLOAD", 0x050u, DH_ACC_RW, 0x0000000Au, 0x0000001Fu},         /* 2^10 symbols */
    {"LOS_MARGIN", 0x054u, DH_ACC_RW, 0x00004519u, 0x0000FFFFu},            /* 26 dB */
    {"TIMING_LIMIT", 0x058u, DH_ACC_RW, 0x00000062u, 0x000000FFu},          /* 5,981 ppm */
    CH_REG(STATUS, 0),
    CH_REG(IRQ_ENABLE, DH_CH_IRQ_ENABLE_RW_MASK),
    CH_REG(LOCK, 0),
    CH_REG(AGC_GAIN, 0),
    CH_REG(MER, 0),
    CH_REG(MER_INFO, 0),
    {"TIMING_RELOADS", 0x098u, DH_ACC_RO, 0x00000000u, 0},
    CH_CNT(CNT_IN_DROPS),
    CH_CNT(CNT_FIFO_ERRORS),
    CH_CNT(CNT_PKTS_SENT),
    CH_CNT(CNT_CORR_BYTES),
    CH_CNT(CNT_CORR_BITS),
    CH_CNT(CNT_UNCORR_PKTS),
    CH_CNT(CNT_RING_DROPS),
    CH_CNT(CNT_DEINT_LOST),
};

#define GLOBAL_REGS (sizeof global_regs / sizeof global_regs[0])
#define CHANNEL_REGS (sizeof channel_regs / sizeof channel_regs[0])

/* The header's copies of the registers above that the table types in. */
static void check_header_copies(void) {
#ifdef DH_CH_LOS_MARGIN_RESET
  static const struct {
    const char *name;
    unsigned offset, reset, rw_mask, header_offset, header_reset, header_rw_mask;
  } copies[] = {
      {"PHASE_GAIN_WIDE", 0x048u, 0x0D070706u, DH_GAIN_RW_MASK, DH_CH_PHASE_GAIN_WIDE_OFS, DH_CH_PHASE_GAIN_WIDE_RESET,
       DH_GAIN_RW_MASK},
      {"PHASE_GAIN_NARROW", 0x04Cu, 0x130C0A08u, DH_GAIN_RW_MASK, DH_CH_PHASE_GAIN_NARROW_OFS,
       DH_CH_PHASE_GAIN_NARROW_RESET, DH_GAIN_RW_MASK},
      {"PHASE_OFFLOAD", 0x050u, 0x0000000Au, 0x1Fu, DH_CH_PHASE_OFFLOAD_OFS, DH_CH_PHASE_OFFLOAD_RESET,
       DH_CH_PHASE_OFFLOAD_RW_MASK},
      {"LOS_MARGIN", 0x054u, 0x00004519u, 0xFFFFu, DH_CH_LOS_MARGIN_OFS, DH_CH_LOS_MARGIN_RESET, DH_CH_LOS_MARGIN_RW_MASK},
  };
  for (size_t i = 0; i < sizeof copies / sizeof copies[0]; i++)
    SW_CHECK(copies[i].header_offset == copies[i].offset && copies[i].header_reset == copies[i].reset &&
                 copies[i].header_rw_mask == copies[i].rw_mask,
             "header: %s at 0x%03x, reset 0x%08x, mask 0x%08x, where the documents give 0x%03x, 0x%08x, 0x%08x",
             copies[i].name, copies[i].header_offset, copies[i].header_reset, copies[i].header_rw_mask,
             copies[i].offset, copies[i].reset, copies[i].rw_mask);
#else
  SW_CHECK(0, "the header gives none of PHASE_GAIN_WIDE, PHASE_GAIN_NARROW, PHASE_OFFLOAD and LOS_MARGIN");
#endif
}

static unsigned global_reset(const reg_desc_t *r) {
  return r->offset == DH_CONFIG ? DH_CONFIG_RESET(channels) : r->reset;
}

/* Word offsets of a channel block that hold a register or table entry. */
static int channel_word_mapped(unsigned offset) {
  for (size_t i = 0; i < CHANNEL_REGS; i++)
    if (channel_regs[i].offset == offset) return 1;
  if (offset >= DH_CH_MAP_OFS && offset < DH_CH_MAP_OFS + 4 * DH_MAP_ENTRIES) return 1;
  return offset >= DH_CH_SRRC_OFS && offset < DH_CH_SRRC_OFS + 4 * DH_SRRC_WORDS;
}

static int address_mapped(unsigned addr) {
  if (addr < DH_CH_BASE(0)) {
    for (size_t i = 0; i < GLOBAL_REGS; i++)
      if (global_regs[i].offset == addr) return 1;
    return 0;
  }
  if (addr >= DH_CAPTURE_BASE) return addr < DH_CAPTURE_ENTRY(DH_CAPTURE_ENTRIES);
  if (addr >= DH_MAP_WIN_BASE) return addr < DH_MAP_WIN(channels, 0);
  if (addr >= DH_CH_BASE(channels)) return 0;
  return channel_word_mapped((addr - DH_CH_BASE(0)) % 0x400u);
}

static void check_reset_map(const char *when) {
  for (size_t i = 0; i < GLOBAL_REGS; i++) {
    unsigned value = reg_read(global_regs[i].offset);
    SW_CHECK(value == global_reset(&global_regs[i]), "%s: %s reads 0x%08x, reset value 0x%08x", when,
             global_regs[i].name, value, global_reset(&global_regs[i]));
  }
  for (int c = 0; c < channels; c++)
    for (size_t i = 0; i < CHANNEL_REGS; i++) {
      unsigned value = reg_read(DH_CH_BASE(c) + channel_regs[i].offset);
      SW_CHECK(value == channel_regs[i].reset, "%s: channel %d %s reads 0x%08x, reset value 0x%08x", when, c,
               channel_regs[i].name, value, channel_regs[i].reset);
    }
  SW_CHECK(tb_irq() == 0, "%s: o_irq high", when);
}

/* Every readable word, for showing that refused accesses change nothing. */
#define DUMP_WORDS (GLOBAL_REGS + 8 * (CHANNEL_REGS + DH_MAP_WIN_ENTRIES + DH_SRRC_WORDS))
static unsigned dump_addr[DUMP_WORDS];
static int dump_words;

static void dump_registers(unsigned *values) {
  dump_words = 0;
  for (size_t i = 0; i < GLOBAL_REGS; i++) dump_addr[dump_words++] = global_regs[i].offset;
  for (int c = 0; c < channels; c++) {
    for (size_t i = 0; i < CHANNEL_REGS; i++) dump_addr[dump_words++] = DH_CH_BASE(c) + channel_regs[i].offset;
    for (unsigned i = 0; i < DH_MAP_ENTRIES; i++) dump_addr[dump_words++] = DH_CH_MAP(c, i);
    for (unsigned i = DH_MAP_ENTRIES; i < DH_MAP_WIN_ENTRIES; i++) dump_addr[dump_words++] = DH_MAP_WIN(c, i);
    for (unsigned k = 0; k < DH_SRRC_WORDS; k++) dump_addr[dump_words++] = DH_CH_SRRC(c, k);
  }
  for (int i = 0; i < dump_words; i++) values[i] = reg_read(dump_addr[i]);
}

static void compare_dump(const unsigned *before, const char *step) {
  static unsigned after[DUMP_WORDS];
  dump_registers(after);
  int differ = 0;
  for (int i = 0; i < dump_words; i++)
    if (before[i] != after[i] && differ++ < 10)
      SW_CHECK(0, "%s changed 0x%04x from 0x%08x to 0x%08x", step, dump_addr[i], before[i], after[i]);
  SW_CHECK(differ == 0, "%s changed %d words", step, differ);
}

/* Patterns written to every RW word of an idle channel. A channel field of
   a global register is kept below NUM_CHANNELS. */
static const unsigned patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au, 0x0F0F0F0Fu};

static unsigned legal_channel_field(unsigned addr, unsigned value) {
  if (addr == DH_SNAPSHOT || addr == DH_CAPTURE_CTRL)
    value = (value & ~DH_SNAPSHOT_CHANNEL_MASK) | (value & (unsigned)(channels - 1));
  return value;
}

static void check_rw_word(const char *name, int chan, unsigned addr, unsigned rw_mask, unsigned avoid, unsigned reset) {
  for (size_t p = 0; p < sizeof patterns / sizeof patterns[0]; p++) {
    unsigned data = legal_channel_field(addr, patterns[p]) & ~avoid;
    reg_write(addr, data);
    unsigned value = reg_read(addr);
    unsigned expected = data & rw_mask;
    SW_CHECK(value == expected, "channel %d %s: wrote 0x%08x, read 0x%08x, expected 0x%08x", chan, name, data, value,
             expected);
  }
  reg_write(addr, reset);
}

static void check_ro_word(const char *name, int chan, unsigned addr) {
  unsigned before = reg_read(addr);
  reg_write(addr, ~before);
  unsigned after = reg_read(addr);
  SW_CHECK(after == before, "channel %d %s is read only, but a write of 0x%08x changed it from 0x%08x to 0x%08x",
           chan, name, ~before, before, after);
}

/* Access type of every word of the global block and of every idle channel,
   from the header's access macros. CTRL, SNAPSHOT and the W1P fields have
   side effects and are checked on their own. */
static void check_access_types(void) {
  for (size_t i = 0; i < GLOBAL_REGS; i++) {
    const reg_desc_t *r = &global_regs[i];
    unsigned addr = r->offset;
    switch (r->access) {
      case DH_ACC_RO: check_ro_word(r->name, -1, addr); break;
      case DH_ACC_WO:
        for (size_t p = 0; p < sizeof patterns / sizeof patterns[0]; p++) {
          reg_write(addr, legal_channel_field(addr, patterns[p]));
          SW_CHECK(reg_read(addr) == 0, "%s is write only but reads 0x%08x", r->name, reg_read(addr));
        }
        break;
      case DH_ACC_RW_W1P:
        check_rw_word(r->name, -1, addr, r->rw_mask, DH_CAPTURE_CTRL_START_MASK, r->reset);
        break;
      default: SW_CHECK(0, "%s has access type %u, which the test does not know", r->name, r->access);
    }
  }

  for (int c = 0; c < channels; c++) {
    for (size_t i = 0; i < CHANNEL_REGS; i++) {
      const reg_desc_t *r = &channel_regs[i];
      unsigned addr = DH_CH_BASE(c) + r->offset;
      switch (r->access) {
        case DH_ACC_RW: check_rw_word(r->name, c, addr, r->rw_mask, 0, r->reset); break;
        case DH_ACC_RO: check_ro_word(r->name, c, addr); break;
        case DH_ACC_W1C: {
          reg_write(addr, 0xFFFFFFFFu);
          unsigned value = reg_read(addr);
          SW_CHECK(value == 0, "channel %d %s: ones written to an idle channel read back as 0x%08x", c, r->name, value);
          break;
        }
        case DH_ACC_RW_W1P: break; /* CTRL */
        default: SW_CHECK(0, "channel %d %s has access type %u, which the test does not know", c, r->name, r->access);
      }
    }

    /* tables of an idle channel, with their wait states */
    int map_waits = 0, srrc_waits = 0;
    for (unsigned i = 0; i < DH_MAP_ENTRIES; i++)
      reg_write(DH_CH_MAP(c, i), ~DH_MAP_BITS_MASK | ((i * 5 + (unsigned)c) & DH_MAP_BITS_MASK));
    for (unsigned i = 0; i < DH_MAP_ENTRIES; i++) {
      unsigned value = reg_read(DH_CH_MAP(c, i));
      if (access_waits() > map_waits) map_waits = access_waits();
      SW_CHECK(value == ((i * 5 + (unsigned)c) & DH_MAP_BITS_MASK), "channel %d MAP[%u] reads 0x%08x", c, i, value);
    }

    /* the map window holds all 256 entries, the first 64 of them the same as MAP */
    for (unsigned i = 0; i < DH_MAP_ENTRIES; i++) {
      unsigned value = reg_read(DH_MAP_WIN(c, i));
      if (access_waits() > map_waits) map_waits = access_waits();
      SW_CHECK(value == ((i * 5 + (unsigned)c) & DH_MAP_BITS_MASK), "channel %d window entry %u reads 0x%08x", c, i,
               value);
    }
    for (unsigned i = 0; i < DH_MAP_WIN_ENTRIES; i++)
      reg_write(DH_MAP_WIN(c, i), ~DH_MAP_BITS_MASK | ((i * 7 + 3 * (unsigned)c + 1) & DH_MAP_BITS_MASK));
    for (unsigned i = 0; i < DH_MAP_WIN_ENTRIES; i++) {
      unsigned value = reg_read(DH_MAP_WIN(c, i));
      if (access_waits() > map_waits) map_waits = access_waits();
      SW_CHECK(value == ((i * 7 + 3 * (unsigned)c + 1) & DH_MAP_BITS_MASK), "channel %d window entry %u reads 0x%08x",
               c, i, value);
    }
    for (unsigned i = 0; i < DH_MAP_ENTRIES; i++) {
      unsigned value = reg_read(DH_CH_MAP(c, i));
      SW_CHECK(value == ((i * 7 + 3 * (unsigned)c + 1) & DH_MAP_BITS_MASK),
               "channel %d MAP[%u] reads 0x%08x after the window writes", c, i, value);
    }
    for (unsigned k = 0; k < DH_SRRC_WORDS; k++) reg_write(DH_CH_SRRC(c, k), 0xABCD0000u | (k * 3121u + (unsigned)c));
    for (unsigned k = 0; k < DH_SRRC_WORDS; k++) {
      unsigned value = reg_read(DH_CH_SRRC(c, k));
      if (access_waits() > srrc_waits) srrc_waits = access_waits();
      SW_CHECK(value == ((k * 3121u + (unsigned)c) & 0xFFFF), "channel %d SRRC[%u] reads 0x%08x", c, k, value);
    }
    SW_CHECK(map_waits <= 3, "channel %d: a MAP read took %d wait states, at most 3", c, map_waits);
    SW_CHECK(srrc_waits <= 23, "channel %d: an SRRC read took %d wait states, at most 23", c, srrc_waits);
  }
}

/* CTRL: ENABLE reads back, RESTART reads zero, a start with the reset
   RATIO is refused with CONFIG_ERR, and a RESTART with PSTRB[0] low does
   nothing. */
static void start_valid(int chan) {
  reg_write(DH_CH_MODE(chan), DH_FIELD_PREP(DH_MODE_ORDER, DH_ORDER_QAM64));
  reg_write(DH_CH_RATIO(chan), 14512292u);
  reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK);
}

static void check_ctrl(int chan) {
  reg_write(DH_CH_CTRL(chan), 0xFFFFFFFFu);
  unsigned ctrl = reg_read(DH_CH_CTRL(chan)), active = reg_read(DH_CH_ACTIVE_MODE(chan));
  unsigned status = reg_read(DH_CH_STATUS(chan));
  SW_CHECK(ctrl == DH_CTRL_ENABLE_MASK, "channel %d CTRL reads 0x%08x after ones, expected ENABLE alone", chan, ctrl);
  SW_CHECK(!DH_FIELD_GET(active, DH_ACTIVE_MODE_RUNNING), "channel %d runs with RATIO 0", chan);
  SW_CHECK(status == DH_STATUS_CONFIG_ERR_MASK, "channel %d STATUS 0x%08x after a start with RATIO 0", chan, status);
  reg_write(DH_CH_STATUS(chan), DH_STATUS_CONFIG_ERR_MASK);
  reg_write(DH_CH_CTRL(chan), 0);

  /* W1P with its strobe low pulses nothing */
  start_valid(chan);
  SW_CHECK(DH_FIELD_GET(reg_read(DH_CH_ACTIVE_MODE(chan)), DH_ACTIVE_MODE_RUNNING), "channel %d did not start", chan);
  reg_write(DH_CH_MODE(chan), DH_FIELD_PREP(DH_MODE_ORDER, 5));
  tb_write_strobe(0xE);
  reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK | DH_CTRL_RESTART_MASK);
  tb_write_strobe(0xF);
  status = reg_read(DH_CH_STATUS(chan));
  active = reg_read(DH_CH_ACTIVE_MODE(chan));
  SW_CHECK(status == 0 && DH_FIELD_GET(active, DH_ACTIVE_MODE_RUNNING),
           "channel %d: RESTART with PSTRB[0] low acted, STATUS 0x%08x ACTIVE_MODE 0x%08x", chan, status, active);
  reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK | DH_CTRL_RESTART_MASK);
  status = reg_read(DH_CH_STATUS(chan));
  active = reg_read(DH_CH_ACTIVE_MODE(chan));
  SW_CHECK(status == DH_STATUS_CONFIG_ERR_MASK && !DH_FIELD_GET(active, DH_ACTIVE_MODE_RUNNING) &&
               DH_FIELD_GET(active, DH_MODE_ORDER) == DH_ORDER_QAM64,
           "channel %d: RESTART with a reserved order gave STATUS 0x%08x ACTIVE_MODE 0x%08x", chan, status, active);
  SW_CHECK(reg_read(DH_CH_CTRL(chan)) == DH_CTRL_ENABLE_MASK, "channel %d CTRL after the refused restart", chan);

  /* W1C with its strobe low clears nothing */
  tb_write_strobe(0xE);
  reg_write(DH_CH_STATUS(chan), 0xFFFFFFFFu);
  tb_write_strobe(0xF);
  SW_CHECK(reg_read(DH_CH_STATUS(chan)) == DH_STATUS_CONFIG_ERR_MASK, "channel %d: W1C with PSTRB[0] low cleared", chan);
  reg_write(DH_CH_STATUS(chan), DH_STATUS_CONFIG_ERR_MASK);
  SW_CHECK(reg_read(DH_CH_STATUS(chan)) == 0, "channel %d: CONFIG_ERR did not clear", chan);
  reg_write(DH_CH_CTRL(chan), 0);

  /* every reserved order code, 1024-QAM among them, is refused at a start */
  for (unsigned order = DH_ORDER_QAM1024; order <= 7u; order++) {
    start_valid(chan);
    reg_write(DH_CH_MODE(chan), DH_FIELD_PREP(DH_MODE_ORDER, order));
    reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK | DH_CTRL_RESTART_MASK);
    status = reg_read(DH_CH_STATUS(chan));
    active = reg_read(DH_CH_ACTIVE_MODE(chan));
    SW_CHECK(status == DH_STATUS_CONFIG_ERR_MASK && !DH_FIELD_GET(active, DH_ACTIVE_MODE_RUNNING),
             "channel %d: a start with order code %u gave STATUS 0x%08x ACTIVE_MODE 0x%08x", chan, order, status,
             active);
    reg_write(DH_CH_STATUS(chan), DH_STATUS_CONFIG_ERR_MASK);
    reg_write(DH_CH_CTRL(chan), 0);
  }
  reg_write(DH_CH_MODE(chan), 0);
  reg_write(DH_CH_RATIO(chan), 0);
}

/* Byte lanes of the RW words and the two ignored address bits */
static void check_lanes(int chan) {
  unsigned addr = DH_CH_EQ_THRESH(chan);
  static const int strobes[] = {0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0};
  for (size_t i = 0; i < sizeof strobes / sizeof strobes[0]; i++) {
    unsigned lanes = 0;
    for (int b = 0; b < 4; b++)
      if (strobes[i] >> b & 1) lanes |= 0xFFu << (8 * b);
    reg_write(addr, 0);
    tb_write_strobe(strobes[i]);
    reg_write(addr, 0xFFFFFFFFu);
    tb_write_strobe(0xF);
    unsigned value = reg_read(addr);
    SW_CHECK(value == lanes, "channel %d EQ_THRESH: PSTRB 0x%x gave 0x%08x", chan, strobes[i], value);
  }
  reg_write(addr + 2, 0x12345678u);
  SW_CHECK(reg_read(addr + 1) == 0x12345678u && reg_read(addr + 3) == 0x12345678u,
           "channel %d EQ_THRESH: PADDR[1:0] not ignored", chan);
  reg_write(addr, DH_CH_EQ_THRESH_RESET);

  /* each lane alone and none, setting and clearing, on every RW word */
  static const int single[] = {0x1, 0x2, 0x4, 0x8, 0x0};
  for (size_t i = 0; i < CHANNEL_REGS; i++) {
    const reg_desc_t *r = &channel_regs[i];
    if (r->access != DH_ACC_RW) continue;
    unsigned word = DH_CH_BASE(chan) + r->offset;
    for (size_t k = 0; k < sizeof single / sizeof single[0]; k++) {
      unsigned lanes = 0;
      for (int b = 0; b < 4; b++)
        if (single[k] >> b & 1) lanes |= 0xFFu << (8 * b);
      for (int set = 0; set < 2; set++) {
        unsigned old = set ? 0u : 0xFFFFFFFFu;
        reg_write(word, old);
        tb_write_strobe(single[k]);
        reg_write(word, ~old);
        tb_write_strobe(0xF);
        unsigned value = reg_read(word), expected = ((~old & lanes) | (old & ~lanes)) & r->rw_mask;
        SW_CHECK(value == expected, "channel %d %s: PSTRB 0x%x over 0x%08x gave 0x%08x, expected 0x%08x", chan,
                 r->name, single[k], old, value, expected);
      }
    }
    reg_write(word, r->reset);
  }
}

/* PSLVERR, with no side effect and no wait state, on every word that no
   register, table or window occupies. */
static void check_unmapped(void) {
  static unsigned before[DUMP_WORDS];
  int refused = 0, served = 0, slow = 0;
  dump_registers(before);
  for (unsigned addr = 0; addr < 0x10000u; addr += 4) {
    if (address_mapped(addr)) continue;
    int err_read, err_write;
    reg_access(0, addr, 0, &err_read);
    int waits_read = access_waits();
    reg_access(1, addr, 0xFFFFFFFFu, &err_write);
    int waits_write = access_waits();
    refused += err_read && err_write;
    if ((!err_read || !err_write) && served++ < 10)
      SW_CHECK(0, "unmapped 0x%04x: read PSLVERR %d, write PSLVERR %d", addr, err_read, err_write);
    if ((waits_read || waits_write) && slow++ < 10)
      SW_CHECK(0, "unmapped 0x%04x: %d and %d wait states", addr, waits_read, waits_write);
  }
  printf("%d unmapped words refused, %d served\n", refused, served);
  SW_CHECK(served == 0 && slow == 0, "%d unmapped words served, %d refused late", served, slow);
  compare_dump(before, "writes to unmapped words");
}

/* Table writes refused while running or with a lane missing */
static void check_table_refusals(int chan) {
  int err;
  static const int map_strobes[] = {0xE, 0x2, 0x0};
  static const int srrc_strobes[] = {0x1, 0x2, 0xD, 0xE, 0x0};
  reg_write(DH_CH_MAP(chan, 9), 0x15);
  reg_write(DH_CH_SRRC(chan, 4), 0x1234);
  for (size_t i = 0; i < sizeof map_strobes / sizeof map_strobes[0]; i++) {
    tb_write_strobe(map_strobes[i]);
    reg_access(1, DH_CH_MAP(chan, 9), 0x2A, &err);
    tb_write_strobe(0xF);
    SW_CHECK(err, "channel %d MAP write with PSTRB 0x%x completed without PSLVERR", chan, map_strobes[i]);
  }
  for (size_t i = 0; i < sizeof srrc_strobes / sizeof srrc_strobes[0]; i++) {
    tb_write_strobe(srrc_strobes[i]);
    reg_access(1, DH_CH_SRRC(chan, 4), 0x4321, &err);
    tb_write_strobe(0xF);
    SW_CHECK(err, "channel %d SRRC write with PSTRB 0x%x completed without PSLVERR", chan, srrc_strobes[i]);
  }
  SW_CHECK(reg_read(DH_CH_MAP(chan, 9)) == 0x15, "channel %d: refused MAP writes changed the entry", chan);
  SW_CHECK(reg_read(DH_CH_SRRC(chan, 4)) == 0x1234, "channel %d: refused SRRC writes changed the word", chan);
  tb_write_strobe(0x1);
  reg_access(1, DH_CH_MAP(chan, 9), 0x2A, &err);
  tb_write_strobe(0x3);
  int err_srrc;
  reg_access(1, DH_CH_SRRC(chan, 4), 0x4321, &err_srrc);
  tb_write_strobe(0xF);
  SW_CHECK(!err && !err_srrc, "channel %d: table writes with their lanes got PSLVERR", chan);
  SW_CHECK(reg_read(DH_CH_MAP(chan, 9)) == 0x2A && reg_read(DH_CH_SRRC(chan, 4)) == 0x4321,
           "channel %d: table writes with their lanes did not land", chan);
  reg_write(DH_MAP_WIN(chan, 200), 0xC3);
  tb_write_strobe(0x2);
  reg_access(1, DH_MAP_WIN(chan, 200), 0x3C, &err);
  tb_write_strobe(0xF);
  SW_CHECK(err, "channel %d window write with PSTRB 0x2 completed without PSLVERR", chan);
  SW_CHECK(reg_read(DH_MAP_WIN(chan, 200)) == 0xC3, "channel %d: a refused window write changed the entry", chan);

  start_valid(chan);
  reg_access(1, DH_CH_MAP(chan, 9), 0x15, &err);
  SW_CHECK(err && access_waits() == 0, "channel %d: MAP write while running, PSLVERR %d after %d wait states", chan, err,
           access_waits());
  reg_access(1, DH_CH_SRRC(chan, 4), 0x1234, &err);
  SW_CHECK(err && access_waits() == 0, "channel %d: SRRC write while running, PSLVERR %d after %d wait states", chan,
           err, access_waits());
  reg_access(1, DH_MAP_WIN(chan, 200), 0x3C, &err);
  SW_CHECK(err && access_waits() == 0, "channel %d: window write while running, PSLVERR %d after %d wait states", chan,
           err, access_waits());
  SW_CHECK(reg_read(DH_CH_MAP(chan, 9)) == 0x2A && reg_read(DH_CH_SRRC(chan, 4)) == 0x4321 &&
               reg_read(DH_MAP_WIN(chan, 200)) == 0xC3,
           "channel %d: refused table writes changed the table", chan);
  reg_write(DH_CH_CTRL(chan), 0);
  reg_write(DH_CH_MODE(chan), 0);
  reg_write(DH_CH_RATIO(chan), 0);
}

/* Channel fields of SNAPSHOT and CAPTURE_CTRL; only a build with fewer than
   eight channels can name one that does not exist. */
static void check_channel_fields(void) {
  int err;
  if (channels == 8) return;
  for (unsigned chan = (unsigned)channels; chan < 8; chan++) {
    reg_access(1, DH_SNAPSHOT, chan, &err);
    SW_CHECK(err, "SNAPSHOT of channel %u in a %d-channel build completed without PSLVERR", chan, channels);
    reg_access(1, DH_CAPTURE_CTRL, chan, &err);
    SW_CHECK(err, "CAPTURE_CTRL naming channel %u completed without PSLVERR", chan);
    SW_CHECK(reg_read(DH_CAPTURE_CTRL) == 0, "refused CAPTURE_CTRL write landed");
    tb_write_strobe(0xE);
    reg_access(1, DH_SNAPSHOT, chan, &err);
    tb_write_strobe(0xF);
    SW_CHECK(!err, "SNAPSHOT with PSTRB[0] low got PSLVERR");
  }
}

/* Capture window: served with its wait states while idle, refused while a
   capture is armed, writes ignored. */
static void check_window(void) {
  int err;
  unsigned first = reg_read(DH_CAPTURE_ENTRY(0));
  int waits = access_waits();
  SW_CHECK(waits == 2, "capture window read took %d wait states, expected 2", waits);
  reg_access(1, DH_CAPTURE_ENTRY(0), ~first, &err);
  SW_CHECK(!err && reg_read(DH_CAPTURE_ENTRY(0)) == first, "capture window write: PSLVERR %d or the entry changed", err);

  /* armed on a channel that never runs */
  int chan = channels - 1;
  reg_write(DH_CAPTURE_CTRL, DH_FIELD_PREP(DH_CAPTURE_CTRL_CHANNEL, chan) | DH_CAPTURE_CTRL_START_MASK);
  unsigned ctrl = reg_read(DH_CAPTURE_CTRL), status = reg_read(DH_CAPTURE_STATUS);
  SW_CHECK(ctrl == (unsigned)chan, "CAPTURE_CTRL reads 0x%08x, START must read 0", ctrl);
  SW_CHECK(status == DH_CAPTURE_STATUS_BUSY_MASK, "CAPTURE_STATUS 0x%08x after START on an idle channel", status);
  reg_access(0, DH_CAPTURE_ENTRY(5), 0, &err);
  SW_CHECK(err && access_waits() == 0, "window read while BUSY: PSLVERR %d after %d wait states", err, access_waits());
  wait_cycles(2000);
  SW_CHECK(reg_read(DH_CAPTURE_STATUS) == DH_CAPTURE_STATUS_BUSY_MASK, "capture on an idle channel left BUSY");
}

/* Accesses whose setup phase is the first cycle after a reset */
static void check_first_cycle(void) {
  int err;
  unsigned enable_addr = DH_CH_IRQ_ENABLE(channels - 1);
  regs_reset_access(10, 1, enable_addr, DH_STATUS_ALL_MASK, &err);
  SW_CHECK(!err, "IRQ_ENABLE write in the first cycle after reset got PSLVERR");
  unsigned value = reg_read(enable_addr);
  SW_CHECK(value == DH_STATUS_ALL_MASK, "IRQ_ENABLE written in the first cycle after reset reads 0x%08x", value);
  reg_write(enable_addr, 0);
  value = regs_reset_access(7, 0, DH_CONFIG, 0, &err);
  SW_CHECK(!err && value == DH_CONFIG_RESET(channels), "CONFIG read in the first cycle after reset: 0x%08x, PSLVERR %d",
           value, err);
  value = regs_reset_access(3, 0, DH_CH_FSYNC(0), 0, &err);
  SW_CHECK(!err && value == DH_CH_FSYNC_RESET, "FSYNC read in the first cycle after reset: 0x%08x, PSLVERR %d", value,
           err);
}

/* WRITES MEETING HARDWARE UPDATES */
/* An input beat taken at edge B lands in the live counter and sets IN_DROP
   at edge B + 3: a SNAPSHOT at B + 4 includes it, one at B + 3 does not. */
#define IN_DROP_DELAY 4

/* Beats of the channel whose increment landed at an edge in [from, to). */
static unsigned drops_between(int chan, long long from, long long to) {
  unsigned count = 0;
  for (int i = 0; i < beats_logged(chan); i++) {
    long long landed = beat_edge(chan, i) + IN_DROP_DELAY - 1;
    count += landed >= from && landed < to;
  }
  return count;
}

/* Beats for a channel that is not running, from a fresh transmitter */
static void start_drops(int chan, uint64_t seed) {
  dh_tx_cfg_t tx_cfg;
  dh_tx_defaults(&tx_cfg);
  tx_cfg.seed = seed;
  dh_tx_init(chan, &tx_cfg);
  tb_source_start(chan, 0);
}

/* Whether a beat of the channel set IN_DROP at an edge in [from, to] */
static int in_drop_set(int chan, long long from, long long to) {
  for (int i = 0; i < beats_logged(chan); i++) {
    long long set = beat_edge(chan, i) + IN_DROP_DELAY - 1;
    if (set >= from && set <= to) return 1;
  }
  return 0;
}

static long long access_edge(void) {
  int write, addr, err, waits;
  return last_access(&write, &addr, &err, &waits);
}

static void check_meetings(int chan) {
  unsigned value;
  log_events(1);
  start_drops(chan, 3100);
  reg_write(DH_CH_MODE(chan), DH_FIELD_PREP(DH_MODE_ORDER, 7));

  /* a W1C meeting the event keeps the bit and clears the others as written */
  for (int offset = IN_DROP_DELAY - 2; offset <= IN_DROP_DELAY; offset++) {
    access_after(EVENT_BEAT, chan, 12, 1, DH_CH_STATUS(chan), 0xFFFFFFFFu, 0xF, NULL);
    reg_write(DH_CH_CTRL(chan), DH_CTRL_ENABLE_MASK); /* CONFIG_ERR */
    reg_write(DH_CH_CTRL(chan), 0);
    long long beat = access_after(EVENT_BEAT, chan, offset, 1, DH_CH_STATUS(chan),
                                  DH_STATUS_IN_DROP_MASK | DH_STATUS_CONFIG_ERR_MASK, 0xF, NULL);
    long long cleared = beat + offset;
    value = reg_read(DH_CH_STATUS(chan));
    unsigned expected = in_drop_set(chan, cleared, access_edge() - 2) ? DH_STATUS_IN_DROP_MASK : 0;
    printf("channel %d: W1C at beat + %d, STATUS 0x%08x\n", chan, offset, value);
    SW_CHECK(value == expected, "channel %d: beat at edge %lld, W1C of IN_DROP and CONFIG_ERR at edge %lld, STATUS "
             "0x%08x, expected 0x%08x", chan, beat, cleared, value, expected);
  }

  /* a read returns the setup cycle's value: the bit shows from B + 5 */
  for (int offset = IN_DROP_DELAY; offset <= IN_DROP_DELAY + 1; offset++) {
    long long cleared = access_after(EVENT_BEAT, chan, 12, 1, DH_CH_STATUS(chan), 0xFFFFFFFFu, 0xF, NULL) + 12;
    long long beat = access_after(EVENT_BEAT, chan, offset, 0, DH_CH_STATUS(chan), 0, 0xF, &value);
    unsigned expected = in_drop_set(chan, cleared, beat + offset - 2) ? DH_STATUS_IN_DROP_MASK : 0;
    SW_CHECK(value == expected, "channel %d: beat at edge %lld, STATUS read ending at edge %lld gave 0x%08x, expected "
             "0x%08x", chan, beat, beat + offset, value, expected);
  }

  /* a SNAPSHOT with CLEAR meeting an increment: not latched, kept live */
  long long cleared = 0;
  access_after(EVENT_BEAT, chan, 12, 1, DH_SNAPSHOT, (unsigned)chan | DH_SNAPSHOT_CLEAR_MASK, 0xF, NULL);
  { int write, addr, err, waits; cleared = last_access(&write, &addr, &err, &waits); }
  for (int offset = IN_DROP_DELAY - 2; offset <= IN_DROP_DELAY + 1; offset++) {
    long long beat = access_after(EVENT_BEAT, chan, offset, 1, DH_SNAPSHOT, (unsigned)chan | DH_SNAPSHOT_CLEAR_MASK,
                                  0xF, NULL);
    long long edge = beat + offset;
    unsigned latched = reg_read(DH_CH_CNT_IN_DROPS(chan));
    unsigned expected = drops_between(chan, cleared, edge);
    SW_CHECK(latched == expected, "channel %d: SNAPSHOT with CLEAR at beat + %d latched %u, expected %u", chan, offset,
             latched, expected);
    reg_write(DH_SNAPSHOT, (unsigned)chan | DH_SNAPSHOT_CLEAR_MASK);
    int write, addr, err, waits;
    long long second = last_access(&write, &addr, &err, &waits);
    unsigned live = reg_read(DH_CH_CNT_IN_DROPS(chan));
    expected = drops_between(chan, edge, second);
    printf("channel %d: SNAPSHOT with CLEAR at beat + %d latched %u, then %u live\n", chan, offset, latched, live);
    SW_CHECK(live == expected,
             "channel %d: SNAPSHOT with CLEAR at beat + %d left %u in the live counter, expected %u", chan, offset,
             live, expected);
    cleared = second;
  }

  /* a SNAPSHOT with PSTRB[0] low latches and clears nothing */
  unsigned latched = reg_read(DH_CH_CNT_IN_DROPS(chan));
  wait_cycles(100);
  tb_write_strobe(0xE);
  reg_write(DH_SNAPSHOT, (unsigned)chan | DH_SNAPSHOT_CLEAR_MASK);
  tb_write_strobe(0xF);
  value = reg_read(DH_CH_CNT_IN_DROPS(chan));
  SW_CHECK(value == latched, "channel %d: SNAPSHOT with PSTRB[0] low changed CNT_IN_DROPS from %u to %u", chan, latched,
           value);
  reg_write(DH_SNAPSHOT, (unsigned)chan | DH_SNAPSHOT_CLEAR_MASK);
  long long snap = access_edge();
  value = reg_read(DH_CH_CNT_IN_DROPS(chan));
  SW_CHECK(value == drops_between(chan, cleared, snap), "channel %d: CNT_IN_DROPS %u after a SNAPSHOT with PSTRB[0] "
           "low, expected %u", chan, value, drops_between(chan, cleared, snap));
  tb_source_stop(chan);
  wait_cycles(100);
  reg_write(DH_CH_STATUS(chan), 0xFFFFFFFFu);
  reg_write(DH_SNAPSHOT, (unsigned)chan | DH_SNAPSHOT_CLEAR_MASK);
  reg_write(DH_CH_MODE(chan), 0);
  log_events(0);
}

static void test_regmap(void) {
  tb_sink_config(100, 0);
  check_header_copies();
  check_reset_map("after the first reset");
  check_access_types();
  for (int c = 0; c < channels; c++) check_ctrl(c);
  check_lanes(channels - 1);
  check_table_refusals(1);
  check_channel_fields();
  check_unmapped();
  check_meetings(channels > 2 ? 2 : 0);
  check_window();
  check_first_cycle();
  check_reset_map("after the resets");
}

/* COUNTERS */
/* Every channel runs 64-QAM at 6.92 MBaud with the loops open. Channel 5's
   coded packet 44 carries exactly eight byte errors and packet 47 nine. */
#define COUNTER_CHANNEL 5
#define PACKET_EIGHT 44
#define PACKET_NINE 47
#define PKTS_SENT_DELAY 3

static unsigned injected_bits(int bytes) {
  unsigned bits = 0;
  for (int k = 0; k < bytes; k++) bits += (unsigned)__builtin_popcount(DH_ERROR_VALUE(k));
  return bits;
}

/* Output packets of the channel whose TLAST transfer came at least the
   counter delay before the SNAPSHOT at edge snap. */
static unsigned packets_before(int chan, long long snap) {
  unsigned count = 0;
  for (int i = 0; i < packets_logged(chan); i++) count += packet_edge(chan, i) + PKTS_SENT_DELAY <= snap;
  return count;
}

static unsigned drops_before(int chan, long long snap) { return drops_between(chan, 0, snap); }

/* A SNAPSHOT one cycle before the stated delay must miss the event and one
   at the delay must hold it. */
static void check_counter_delays(int beat_chan, int packet_chan) {
  for (int offset = IN_DROP_DELAY - 1; beat_chan >= 0 && offset <= IN_DROP_DELAY; offset++) {
    long long beat = access_after(EVENT_BEAT, beat_chan, offset, 1, DH_SNAPSHOT, (unsigned)beat_chan, 0xF, NULL);
    unsigned latched = reg_read(DH_CH_CNT_IN_DROPS(beat_chan)), expected = drops_before(beat_chan, beat + offset);
    printf("channel %d: SNAPSHOT %d cycles after an input drop, CNT_IN_DROPS %u, expected %u\n", beat_chan, offset,
           latched, expected);
    SW_CHECK(latched == expected, "channel %d: beat at edge %lld, SNAPSHOT at edge %lld, CNT_IN_DROPS %u, expected %u",
             beat_chan, beat, beat + offset, latched, expected);
  }
  if (packet_chan < 0) return;
  for (int offset = PKTS_SENT_DELAY - 1; offset <= PKTS_SENT_DELAY; offset++) {
    long long last = access_after(EVENT_TLAST, packet_chan, offset, 1, DH_SNAPSHOT, (unsigned)packet_chan, 0xF, NULL);
    unsigned latched = reg_read(DH_CH_CNT_PKTS_SENT(packet_chan)), expected = packets_before(packet_chan, last + offset);
    printf("channel %d: SNAPSHOT %d cycles after a packet's TLAST, CNT_PKTS_SENT %u, expected %u\n", packet_chan, offset,
           latched, expected);
    SW_CHECK(latched == expected, "channel %d: TLAST at edge %lld, SNAPSHOT at edge %lld, CNT_PKTS_SENT %u, expected %u",
             packet_chan, last, last + offset, latched, expected);
  }
}

static void test_counters(long limit_cycles) {
  plan_t plan = {DH_QAM64, 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0};
  int chan = COUNTER_CHANNEL;
  need_alignment = 1;
  log_events(1);
  tb_sink_config(100, 0);

  /* input drops on a channel that is not running yet */
  start_drops(2, 3200);
  check_counter_delays(2, -1);
  tb_source_stop(2);
  wait_cycles(100);
  reg_write(DH_SNAPSHOT, 2 | DH_SNAPSHOT_CLEAR_MASK);
  reg_write(DH_CH_STATUS(2), DH_STATUS_ALL_MASK);
  log_events(1);

  for (int c = 0; c < channels; c++) {
    if (c == chan) {
      memset(&impairments, 0, sizeof impairments);
      impairments.slip_symbol = -1;
      impairments.los_start = -1;
      impairments.error_count = 2;
      impairments.error_packet[0] = PACKET_EIGHT;
      impairments.error_bytes[0] = DH_RS_T;
      impairments.error_packet[1] = PACKET_NINE;
      impairments.error_bytes[1] = DH_RS_T + 1;
      use_impairments = 1;
    }
    channel_start(c, &plan, 3300 + (uint64_t)c, 0, 0);
  }

  long waited = 0;
  while (waited < limit_cycles && (tb_first_index(chan) < 0 || tb_first_index(chan) + tb_packets(chan) <= PACKET_NINE + 2)) {
    wait_cycles(20000);
    waited += 20000;
  }
  printf("channel %d: first packet %d, %d packets after %ld cycles\n", chan, tb_first_index(chan), tb_packets(chan),
         waited);
  SW_CHECK(tb_first_index(chan) >= 0 && tb_first_index(chan) < PACKET_EIGHT,
           "channel %d: output started at packet %d, not before the damaged packets", chan, tb_first_index(chan));
  SW_CHECK(tb_first_index(chan) + tb_packets(chan) > PACKET_NINE + 2, "channel %d: packet %d did not arrive", chan,
           PACKET_NINE + 2);

  check_counter_delays(-1, chan);

  /* every counter of every channel against what was injected and seen */
  for (int c = 0; c < channels; c++) {
    dh_rx_counts_t model;
    dh_rx_counts(c, &model);
    reg_write(DH_SNAPSHOT, (unsigned)c);
    int write, addr, err, waits;
    long long snap = last_access(&write, &addr, &err, &waits);
    unsigned cnt[DH_CNT_COUNT];
    for (unsigned k = 0; k < DH_CNT_COUNT; k++) cnt[k] = reg_read(DH_CH_CNT_IN_DROPS(c) + 4 * k);
    unsigned bytes = c == chan ? DH_RS_T : 0, bits = c == chan ? injected_bits(DH_RS_T) : 0, uncorrectable = c == chan;
    printf("channel %d: in-drops %u fifo %u sent %u corrected bytes %u bits %u uncorrectable %u ring %u deint %u, "
           "sink %d packets, model %u %u %u\n",
           c, cnt[0], cnt[1], cnt[2], cnt[3], cnt[4], cnt[5], cnt[6], cnt[7], tb_packets(c), model.corrected_bytes,
           model.corrected_bits, model.uncorrectable);
    SW_CHECK(cnt[0] == 0 && cnt[1] == 0 && cnt[6] == 0 && cnt[7] == 0,
             "channel %d: in-drops %u, FIFO errors %u, ring drops %u, deinterleaver losses %u, expected none", c,
             cnt[0], cnt[1], cnt[6], cnt[7]);
    SW_CHECK(cnt[2] == packets_before(c, snap), "channel %d: CNT_PKTS_SENT %u, %u packets left before the SNAPSHOT", c,
             cnt[2], packets_before(c, snap));
    SW_CHECK(cnt[3] == bytes && cnt[4] == bits && cnt[5] == uncorrectable,
             "channel %d: corrected bytes %u bits %u, uncorrectable %u, injected %u bytes %u bits and %u uncorrectable",
             c, cnt[3], cnt[4], cnt[5], bytes, bits, uncorrectable);
    SW_CHECK(cnt[3] == model.corrected_bytes && cnt[4] == model.corrected_bits && cnt[5] == model.uncorrectable,
             "channel %d: counters differ from the model's decoder on the design's bytes", c);
    unsigned status = reg_read(DH_CH_STATUS(c));
    unsigned expected_status = c == chan ? DH_STATUS_RS_FAIL_MASK : 0;
    SW_CHECK((status & (DH_STATUS_RS_FAIL_MASK | DH_STATUS_IN_DROP_MASK | DH_STATUS_FIFO_ERR_MASK |
                        DH_STATUS_RING_DROP_MASK | DH_STATUS_CNT_SAT_MASK | DH_STATUS_DEINT_LOST_MASK)) ==
                 expected_status,
             "channel %d: STATUS 0x%08x", c, status);
  }

  /* a SNAPSHOT with CLEAR meeting a packet's increment keeps it live */
  long long last = access_after(EVENT_TLAST, chan, PKTS_SENT_DELAY - 1, 1, DH_SNAPSHOT,
                                (unsigned)chan | DH_SNAPSHOT_CLEAR_MASK, 0xF, NULL);
  unsigned latched = reg_read(DH_CH_CNT_PKTS_SENT(chan));
  reg_write(DH_SNAPSHOT, (unsigned)chan | DH_SNAPSHOT_CLEAR_MASK);
  unsigned live = reg_read(DH_CH_CNT_PKTS_SENT(chan));
  printf("channel %d: SNAPSHOT with CLEAR %d cycles after a TLAST latched %u, then %u live\n", chan,
         PKTS_SENT_DELAY - 1, latched, live);
  SW_CHECK(latched == packets_before(chan, last + PKTS_SENT_DELAY - 1) && live == 1,
           "channel %d: TLAST at edge %lld, SNAPSHOT with CLEAR at %lld latched %u and left %u live, expected %u and 1",
           chan, last, last + PKTS_SENT_DELAY - 1, latched, live, packets_before(chan, last + PKTS_SENT_DELAY - 1));
  log_events(0);
}

/* First logged decision of the channel after edge, in the given epoch
   (any epoch when epoch < 0); -1 if none. */
static int first_decision_after(int chan, long long edge, int epoch) {
  for (int i = 0; i < decisions_logged(chan); i++) {
    int e, sre, sim, dre, dim;
    long long at = decision(chan, i, &e, &sre, &sim, &dre, &dim);
    if (at > edge && (epoch < 0 || e == epoch)) return i;
  }
  return -1;
}

/* MER */
/* Window lengths per channel: the reset length, longer ones, one below the
   clamp, one changed while its channel runs and one whose channel restarts. */
#define MER_DD 0
#define MER_CHANGED 3
#define MER_RESTARTED 7
#define MER_STEPPED 1
#define MER_CMA 4 /* switched to constant modulus and back beside MER_DD */
#define MER_CODE3 5 /* EQ_MODE written as 3 and back to 0, both held taps */
#define MER_STEP_DB 12
static const int mer_window_at_start[PLAN_COUNT] = {-1, 12, 0, 10, 12, 12, 13, 12};
#define MER_WINDOW_LATER 12

/* The register's reference power is the constellation's mean, the
   testbench's the mean of the window's own decisions. Below 4,096 symbols
   the two differ by more than the tolerance, so shorter windows are
   checked on the exact sum only. */
#define MER_DB_MIN_LOG2 12

/* MER and MER_INFO take a window's result 5 cycles after its last decision */
#define MER_POST_DELAY 5

static const unsigned mer_reference[] = {DH_MER_PREF_QAM16, DH_MER_PREF_QAM32, DH_MER_PREF_QAM64, DH_MER_PREF_QAM128,
                                         DH_MER_PREF_QAM256};

static int clamp_log2(int value) { return value < (int)DH_MER_LOG2_MIN ? (int)DH_MER_LOG2_MIN : value > (int)DH_MER_LOG2_MAX ? (int)DH_MER_LOG2_MAX : value; }

typedef struct {
  int windows;         /* posted since reset */
  int log2;            /* of the last one */
  unsigned long long error; /* exact error sum of the last one, LSBs squared */
  double signal;       /* the testbench's decision power over it */
} mer_result_t;

/* MER_WINDOW values of a channel and the edges at which they were written */
static long long window_edge[PLAN_COUNT][4];
static int window_value[PLAN_COUNT][4], window_writes[PLAN_COUNT];

static void write_window(int chan, int value) {
  int write, addr, err, waits;
  reg_write(DH_CH_MER_WINDOW(chan), (unsigned)value);
  window_edge[chan][window_writes[chan]] = last_access(&write, &addr, &err, &waits);
  window_value[chan][window_writes[chan]++] = value;
}

static int window_at(int chan, long long edge) {
  int value = (int)DH_CH_MER_WINDOW_RESET;
  for (int i = 0; i < window_writes[chan]; i++)
    if (window_edge[chan][i] < edge) value = window_value[chan][i];
  return clamp_log2(value);
}

/* Windows from the decision log: each starts at the first decision of an
   epoch or after the last window, takes the length in force at its first
   decision, and only windows of the epoch in force when they end count. */
static mer_result_t mer_windows(int chan, int from) {
  mer_result_t result = {0, 0, 0, 0};
  int total = decisions_logged(chan), start = from;
  while (start < total) {
    int epoch, sre, sim, dre, dim;
    long long first = decision(chan, start, &epoch, &sre, &sim, &dre, &dim);
    int log2 = window_at(chan, first), length = 1 << log2, end = start, taken = 0;
    unsigned long long error = 0;
    double signal = 0;
    while (end < total && taken < length) {
      int e;
      decision(chan, end, &e, &sre, &sim, &dre, &dim);
      if (e != epoch) break;
      if (!decision_held(chan, end)) {
        long long er = 512LL * dre - sre, ei = 512LL * dim - sim;
        error += (unsigned long long)(er * er + ei * ei);
        signal += 262144.0 * ((double)dre * dre + (double)dim * dim);
        taken++;
      }
      end++;
    }
    if (taken == length) {
      result.windows++;
      result.log2 = log2;
      result.error = error;
      result.signal = signal;
      start = end;
    } else if (end < total) {
      start = end; /* a new epoch discards the window in progress */
    } else {
      break;
    }
  }
  return result;
}

/* Windows from decision from up to decision to, where a change of the
   equalizer mode discards the window in progress. The channels that switch
   mode keep one window length for the whole run. */
#define MER_LAST_EDGE (1LL << 62)
static mer_result_t mer_windows_between(int chan, int from, int to) {
  mer_result_t result = {0, 0, 0, 0};
  int length = 1 << window_at(chan, MER_LAST_EDGE);
  for (int start = from;;) {
    unsigned long long error = 0;
    double signal = 0;
    int i = start, taken = 0;
    for (; i < to && taken < length; i++) {
      int epoch, sre, sim, dre, dim;
      if (decision_held(chan, i)) continue;
      decision(chan, i, &epoch, &sre, &sim, &dre, &dim);
      long long er = 512LL * dre - sre, ei = 512LL * dim - sim;
      error += (unsigned long long)(er * er + ei * ei);
      signal += 262144.0 * ((double)dre * dre + (double)dim * dim);
      taken++;
    }
    if (taken < length) break;
    start = i;
    result.windows++;
    result.log2 = window_at(chan, MER_LAST_EDGE);
    result.error = error;
    result.signal = signal;
  }
  return result;
}

/* MODE GUARD */
/* With OVERRIDE set the mode is LOOPCTL.EQ_MODE = 2, which the unit sees
   from the cycle after the write. Decisions that leave the slicer from four
   cycles before that on are guarded: the first 8 are left out, and the next
   opens a new window. The decision log files a decision under the edge that
   ends its cycle, so the first guarded one is the first filed after edge
   write - 4. */
#define MER_GUARD 8
#define MER_GUARD_LEAD 4

/* cycles of running before the switches and after them, and of LMS after its third window */
#define MER_HALF 500000
#define MER_LMS_MORE 120000

static int mer_guard_start(int chan, long long write_edge) {
  return first_decision_after(chan, write_edge - MER_GUARD_LEAD, -1);
}

/* When the register's last window does not match the rule's cut, the cuts
   near it that would explain it, for the log. */
static void mer_explain(int chan, int rule_cut, int to, unsigned mer) {
  for (int cut = rule_cut - 12; cut <= rule_cut + 12; cut++) {
    if (cut < 0) continue;
    mer_result_t r = mer_windows_between(chan, cut, to);
    if (r.windows && r.error / 256 == mer)
      printf("channel %d: MER 0x%08x is the window of a cut at decision %d, the rule gives %d\n", chan, mer, cut,
             rule_cut);
  }
}

/* Windows from the first decision that end before decision until */
static mer_result_t mer_windows_until(int chan, int until) {
  mer_result_t result = {0, 0, 0, 0};
  int length = 1 << window_at(chan, MER_LAST_EDGE), taken = 0;
  for (int i = 0; i < until; i++) taken += !decision_held(chan, i);
  result.windows = taken / length;
  return result;
}

static void test_mer_register(void) {
  plan_t quiet = {DH_QAM256, 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0};
  plan_t noisy = quiet;
  noisy.es_n0_db = 30;
  need_alignment = 1;
  tb_sink_config(100, 0);
  log_events(1);
  log_decisions(0xFF);
  /* EQ_DD is held clear, since with OVERRIDE set LOCK.EQ_DD follows its
     detector: no post is good below ENTER_LMS 0 and none bad above
     EXIT_LMS 0xFFFF. */
  for (int c = 0; c < channels; c++) {
    reg_write(DH_CH_EQ_THRESH(c), DH_FIELD_PREP(DH_EQ_THRESH_EXIT_LMS, 0xFFFF));
    if (mer_window_at_start[c] >= 0) write_window(c, mer_window_at_start[c]);
    channel_start(c, c < 4 ? &quiet : &noisy, 3400 + (uint64_t)c, 0, 0);
  }
  wait_cycles(MER_HALF);

  /* MER_INFO of the 16-symbol channel read 5 and 6 edges after the decision
     that ends a window: a read whose setup cycle is at least 5 cycles after
     that decision's cycle shows the new post */
  for (int offset = MER_POST_DELAY + 1; offset >= MER_POST_DELAY; offset--) {
    int chan = 2, n = decisions_logged(chan), last = ((n + 32) / 16 + 1) * 16 - 1, epoch, sre, sim, dre, dim;
    unsigned info;
    skip_events(last - n);
    long long end = access_after(EVENT_DECISION, chan, offset, 0, DH_CH_MER_INFO(chan), 0, 0xF, &info);
    SW_CHECK(decision(chan, last, &epoch, &sre, &sim, &dre, &dim) == end, "channel %d: decision %d was not at edge %lld",
             chan, last, end);
    unsigned posts = (unsigned)((last + 1) / 16 - (offset > MER_POST_DELAY ? 0 : 1)) & 0xFF;
    printf("channel %d: MER_INFO read ending %d edges after the window's last decision, POSTS %u, expected %u\n", chan,
           offset, DH_FIELD_GET(info, DH_MER_INFO_POSTS), posts);
    SW_CHECK(DH_FIELD_GET(info, DH_MER_INFO_POSTS) == posts, "channel %d: window ends with the decision at edge %lld, "
             "MER_INFO read ending at edge %lld shows POSTS %u, expected %u", chan, end, end + offset,
             DH_FIELD_GET(info, DH_MER_INFO_POSTS), posts);
  }

  /* A level step down on channel 1, and back up later. The decisions of the
     step's span are held, and the windows go on across them. */
  dh_tx_step_now(MER_STEPPED, -MER_STEP_DB);

  /* Channel 0 is switched to LMS, which with OVERRIDE set is the mode that
     cuts the window in progress, and later back to held taps. Right after
     the third window of the LMS stretch ends, MER and MER_INFO must show it. */
  reg_write(DH_CH_LOOPCTL(MER_DD), DH_LOOPCTL_OVERRIDE_MASK | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, DH_EQ_MODE_LMS));
  long long switched = access_edge();
  /* Channel MER_CMA goes from held taps to constant modulus and back, which
     must cut its windows in the same way. */
  reg_write(DH_CH_LOOPCTL(MER_CMA), DH_LOOPCTL_OVERRIDE_MASK | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, DH_EQ_MODE_CMA));
  long long switched_cma = access_edge();
  /* Code 3 holds the taps as 0 does, so channel MER_CODE3's windows must go
     on across these writes: its final check expects no cut. */
  unsigned code3_loopctl = reg_read(DH_CH_LOOPCTL(MER_CODE3)) & ~DH_LOOPCTL_EQ_MODE_MASK;
  reg_write(DH_CH_LOOPCTL(MER_CODE3), code3_loopctl | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, 3));
  int dd_length = 1 << window_at(MER_DD, 0);
  wait_cycles(2000);
  int guard_lms = mer_guard_start(MER_DD, switched), cut_lms = guard_lms + MER_GUARD;
  {
    int n = decisions_logged(MER_DD), last = cut_lms + 3 * dd_length - 1;
    unsigned mer;
    SW_CHECK(guard_lms >= 0 && last > n, "channel %d: the LMS stretch's third window ended before it was aimed at",
             MER_DD);
    skip_events(last - n);
    access_after(EVENT_DECISION, MER_DD, MER_POST_DELAY + 1, 0, DH_CH_MER(MER_DD), 0, 0xF, &mer);
    unsigned info = reg_read(DH_CH_MER_INFO(MER_DD));
    mer_result_t r = mer_windows_between(MER_DD, cut_lms, last + 1);
    int before = mer_windows_until(MER_DD, guard_lms).windows;
    printf("channel %d: LMS from edge %lld, first guarded decision %d, windows restart at decision %d; MER 0x%08x "
           "after the third LMS window, whose error sum over 256 is 0x%08llx, MER_INFO 0x%08x\n",
           MER_DD, switched, guard_lms, cut_lms, mer, r.error / 256, info);
    SW_CHECK(r.windows == 3 && mer == (unsigned)(r.error / 256),
             "channel %d: MER 0x%08x after the third LMS window, the window from decision %d gives 0x%08llx", MER_DD,
             mer, cut_lms, r.error / 256);
    if (mer != (unsigned)(r.error / 256)) mer_explain(MER_DD, cut_lms, last + 1, mer);
    SW_CHECK(DH_FIELD_GET(info, DH_MER_INFO_EQ_DD), "channel %d: MER_INFO.EQ_DD clear for a window in LMS", MER_DD);
    SW_CHECK(DH_FIELD_GET(info, DH_MER_INFO_POSTS) == (unsigned)((before + 3) & 0xFF),
             "channel %d: MER_INFO.POSTS %u, expected %d windows before LMS and 3 in it", MER_DD,
             DH_FIELD_GET(info, DH_MER_INFO_POSTS), before);
  }
  wait_cycles(MER_LMS_MORE);
  dh_tx_step_now(MER_STEPPED, MER_STEP_DB);
  reg_write(DH_CH_LOOPCTL(MER_DD), DH_LOOPCTL_OVERRIDE_MASK | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, DH_EQ_MODE_HOLD));
  long long switched_back = access_edge();
  reg_write(DH_CH_LOOPCTL(MER_CMA), DH_LOOPCTL_OVERRIDE_MASK | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, DH_EQ_MODE_HOLD));
  long long switched_back_cma = access_edge();
  reg_write(DH_CH_LOOPCTL(MER_CODE3), code3_loopctl);

  /* a new length written just after a window has started */
  int length = 1 << clamp_log2(mer_window_at_start[MER_CHANGED]);
  for (int waited = 0; waited < 200000 && decisions_logged(MER_CHANGED) % length > length / 2; waited += 100)
    wait_cycles(100);
  write_window(MER_CHANGED, MER_WINDOW_LATER);

  /* a software restart */
  tb_source_stop(MER_RESTARTED);
  tb_restart_stream(MER_RESTARTED);
  restart_running = 1;
  channel_start(MER_RESTARTED, &noisy, 3500, 0, 0);
  wait_cycles(MER_HALF);

  /* stop every source, so nothing is posted while the results are read */
  for (int c = 0; c < channels; c++) tb_source_stop(c);
  wait_cycles(4000);

  /* Windows of channel 0: those before the switch to LMS, those of the LMS
     stretch and those after the switch back, each stretch opening after its
     guard and the window in progress at each switch discarded. */
  int guard_hold = mer_guard_start(MER_DD, switched_back), mer_cut = guard_hold + MER_GUARD;
  int dd_windows = mer_windows_until(MER_DD, guard_lms).windows + mer_windows_between(MER_DD, cut_lms, guard_hold).windows;
  printf("channel %d: held taps from edge %lld, first guarded decision %d, windows restart at decision %d\n", MER_DD,
         switched_back, guard_hold, mer_cut);
  SW_CHECK(guard_hold > cut_lms, "channel %d: no decision after the switch back", MER_DD);
  if (guard_hold <= cut_lms) mer_cut = 0;
  int guard_cma = mer_guard_start(MER_CMA, switched_cma), cut_cma = guard_cma + MER_GUARD;
  int guard_cma_back = mer_guard_start(MER_CMA, switched_back_cma), cma_cut = guard_cma_back + MER_GUARD;
  int cma_windows = mer_windows_until(MER_CMA, guard_cma).windows +
                    mer_windows_between(MER_CMA, cut_cma, guard_cma_back).windows;
  printf("channel %d: constant modulus from edge %lld, windows restart at decision %d; held taps from edge %lld, "
         "windows restart at decision %d; %d windows before the switch back\n",
         MER_CMA, switched_cma, cut_cma, switched_back_cma, cma_cut, cma_windows);
  SW_CHECK(guard_cma >= 0 && guard_cma_back > cut_cma, "channel %d: no decision after a mode switch", MER_CMA);
  if (guard_cma < 0 || guard_cma_back <= cut_cma) cma_cut = 0;
  int held[PLAN_COUNT] = {0};
  for (int c = 0; c < channels; c++)
    for (int i = 0; i < decisions_logged(c); i++) held[c] += decision_held(c, i);
  printf("held decisions per channel: %d %d %d %d %d %d %d %d\n", held[0], held[1], held[2], held[3], held[4], held[5],
         held[6], held[7]);
  SW_CHECK(held[MER_STEPPED] > 0, "channel %d: no decision held across two %d dB level steps", MER_STEPPED,
           MER_STEP_DB);
  for (int c = 0; c < channels; c++) {
    unsigned mer = reg_read(DH_CH_MER(c)), info = reg_read(DH_CH_MER_INFO(c));
    mer_result_t expected = mer_windows(c, c == MER_DD ? mer_cut : c == MER_CMA ? cma_cut : 0);
    if (c == MER_DD) expected.windows += dd_windows;
    if (c == MER_CMA) expected.windows += cma_windows;
    unsigned long long scaled = expected.error / 256;
    unsigned want = scaled > 0xFFFFFFFFull ? 0xFFFFFFFFu : (unsigned)scaled;
    unsigned order = DH_FIELD_GET(reg_read(DH_CH_ACTIVE_MODE(c)), DH_MODE_ORDER);
    double register_db = mer ? 10 * log10((double)mer_reference[order] * ldexp(1, (int)DH_FIELD_GET(info, DH_MER_INFO_LOG2)) / mer) : -1;
    double testbench_db = expected.error ? 10 * log10(expected.signal / (double)expected.error) : -1;
    printf("channel %d: MER 0x%08x (%.2f dB), MER_INFO 0x%08x; testbench %d windows, last of 2^%d symbols, error sum "
           "%llu, %.2f dB\n",
           c, mer, register_db, info, expected.windows, expected.log2, expected.error, testbench_db);
    SW_CHECK(expected.windows > 0, "channel %d: no complete window in the run", c);
    SW_CHECK(DH_FIELD_GET(info, DH_MER_INFO_POSTS) == (unsigned)(expected.windows & 0xFF),
             "channel %d: MER_INFO.POSTS %u, %d windows ended", c, DH_FIELD_GET(info, DH_MER_INFO_POSTS),
             expected.windows);
    SW_CHECK(DH_FIELD_GET(info, DH_MER_INFO_LOG2) == (unsigned)expected.log2, "channel %d: MER_INFO.LOG2 %u, expected %d",
             c, DH_FIELD_GET(info, DH_MER_INFO_LOG2), expected.log2);
    SW_CHECK(!DH_FIELD_GET(info, DH_MER_INFO_EQ_DD), "channel %d: MER_INFO.EQ_DD set with the taps held", c);
    SW_CHECK(mer == want, "channel %d: MER 0x%08x, the window's error sum over 256 is 0x%08x", c, mer, want);
    if (c == MER_DD && mer != want) mer_explain(c, mer_cut, decisions_logged(c), mer);
    if (c == MER_CMA && mer != want) mer_explain(c, cma_cut, decisions_logged(c), mer);
    if (expected.log2 >= MER_DB_MIN_LOG2)
      SW_CHECK(fabs(register_db - testbench_db) <= 0.3, "channel %d: MER %.2f dB from the register, %.2f dB measured "
               "by the testbench on the same symbols", c, register_db, testbench_db);
  }
  log_events(0);
  log_decisions(0);
}

/* CAPTURE */
/* Every channel runs at 6.92 MBaud with the loops open and the orders
   mixed, so a capture of 4,096 symbols takes about 230,000 cycles. */
static const int capture_orders[PLAN_COUNT] = {DH_QAM256, DH_QAM64, DH_QAM16, DH_QAM128,
                                               DH_QAM32,  DH_QAM256, DH_QAM64, DH_QAM16};

static plan_t capture_plan(int chan) {
  plan_t plan = {capture_orders[chan], 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0};
  return plan;
}

static unsigned capture_entry(int slicer_re, int slicer_im) {
  int re = slicer_re >> 5, im = slicer_im >> 5;
  re = re > 255 ? 255 : re < -256 ? -256 : re;
  im = im > 255 ? 255 : im < -256 ? -256 : im;
  return ((unsigned)im << 16) | ((unsigned)re & 0xFFFFu);
}

static unsigned capture_status(void) { return reg_read(DH_CAPTURE_STATUS); }

/* Waits until the capture is no longer BUSY; returns CAPTURE_STATUS. A
   window read while BUSY must be refused without a wait state. */
static unsigned capture_wait(long limit_cycles) {
  unsigned status = capture_status();
  int refused_checked = 0;
  for (long waited = 0; waited < limit_cycles && (status & DH_CAPTURE_STATUS_BUSY_MASK); waited += 5000) {
    if (!refused_checked) {
      int err;
      reg_access(0, DH_CAPTURE_ENTRY(1), 0, &err);
      SW_CHECK(err && access_waits() == 0, "capture window read while BUSY: PSLVERR %d after %d wait states", err,
               access_waits());
      refused_checked = 1;
    }
    wait_cycles(5000);
    status = capture_status();
  }
  return status;
}

/* Entries [0, count) against logged decisions from index first on */
static int compare_capture(int chan, int first, int count, const char *what) {
  int mismatches = 0, epoch0 = -1;
  SW_CHECK(first >= 0 && first + count <= decisions_logged(chan), "%s: channel %d logged %d decisions, %d needed from %d",
           what, chan, decisions_logged(chan), count, first);
  if (first < 0 || first + count > decisions_logged(chan)) return -1;
  for (int n = 0; n < count; n++) {
    int epoch, sre, sim, dre, dim;
    decision(chan, first + n, &epoch, &sre, &sim, &dre, &dim);
    if (n == 0) epoch0 = epoch;
    unsigned entry = reg_read(DH_CAPTURE_ENTRY(n)), expected = capture_entry(sre, sim);
    if (entry != expected || epoch != epoch0) {
      if (mismatches++ < 8)
        SW_CHECK(0, "%s: channel %d entry %d reads 0x%08x, slicer input (%d, %d) of decision %d gives 0x%08x", what,
                 chan, n, entry, sre, sim, first + n, expected);
    }
  }
  printf("%s: channel %d, %d entries compared from decision %d, %d differ\n", what, chan, count, first, mismatches);
  SW_CHECK(mismatches == 0, "%s: channel %d, %d of %d entries differ", what, chan, mismatches, count);
  return mismatches;
}

static long long capture_start(int chan, int wait_lock) {
  int write, addr, err, waits;
  reg_write(DH_CAPTURE_CTRL, DH_FIELD_PREP(DH_CAPTURE_CTRL_CHANNEL, chan) |
                                 DH_FIELD_PREP(DH_CAPTURE_CTRL_WAIT_LOCK, wait_lock) | DH_CAPTURE_CTRL_START_MASK);
  return last_access(&write, &addr, &err, &waits);
}

static void check_capture_done(int chan, unsigned status, const char *what) {
  unsigned expected = DH_CAPTURE_STATUS_DONE_MASK | DH_FIELD_PREP(DH_CAPTURE_STATUS_ENTRIES, DH_CAPTURE_ENTRIES);
  SW_CHECK(status == expected, "%s: channel %d CAPTURE_STATUS 0x%08x, expected 0x%08x", what, chan, status, expected);
  for (int c = 0; c < channels; c++) {
    unsigned bit = reg_read(DH_CH_STATUS(c)) & DH_STATUS_CAPTURE_DONE_MASK;
    SW_CHECK(!bit == (c != chan), "%s: channel %d CAPTURE_DONE %s", what, c, bit ? "set" : "clear");
    reg_write(DH_CH_STATUS(c), DH_STATUS_CAPTURE_DONE_MASK);
  }
}

static void test_capture(long cycles) {
  plan_t plans[PLAN_COUNT];
  long limit = 600000;
  (void)cycles;
  tb_sink_config(100, 0);
  log_events(1);
  log_decisions(0xFF);

  /* armed before channel 0 is enabled, so it takes the first symbols */
  long long armed = capture_start(0, 0);
  unsigned status = capture_status();
  SW_CHECK(status == DH_CAPTURE_STATUS_BUSY_MASK, "CAPTURE_STATUS 0x%08x while armed on a disabled channel", status);
  for (int c = 0; c < channels; c++) {
    plans[c] = capture_plan(c);
    channel_start(c, &plans[c], 3600 + (uint64_t)c, 0, 0);
  }
  status = capture_wait(limit);
  check_capture_done(0, status, "capture armed before the start");
  compare_capture(0, first_decision_after(0, armed, -1), DH_CAPTURE_ENTRIES, "capture armed before the start");

  /* one capture per channel with the other seven running */
  for (int c = 1; c < channels; c++) {
    long long start = capture_start(c, 0);
    status = capture_wait(limit);
    check_capture_done(c, status, "capture at once");
    compare_capture(c, first_decision_after(c, start, -1), DH_CAPTURE_ENTRIES, "capture at once");
  }

  /* a second START while one runs abandons the first without CAPTURE_DONE */
  capture_start(2, 0);
  for (int waited = 0; waited < 100000 && DH_FIELD_GET(capture_status(), DH_CAPTURE_STATUS_ENTRIES) < 1000;
       waited += 2000)
    wait_cycles(2000);
  unsigned running = DH_FIELD_GET(capture_status(), DH_CAPTURE_STATUS_ENTRIES);
  reg_write(DH_CAPTURE_CTRL, DH_FIELD_PREP(DH_CAPTURE_CTRL_CHANNEL, 3) | DH_CAPTURE_CTRL_WAIT_LOCK_MASK);
  wait_cycles(2000);
  status = capture_status();
  SW_CHECK((status & DH_CAPTURE_STATUS_BUSY_MASK) && DH_FIELD_GET(status, DH_CAPTURE_STATUS_ENTRIES) > running,
           "CAPTURE_CTRL written without START: CAPTURE_STATUS 0x%08x, %u entries before", status, running);
  long long second = capture_start(5, 0);
  status = capture_status();
  SW_CHECK((status & (DH_CAPTURE_STATUS_BUSY_MASK | DH_CAPTURE_STATUS_DONE_MASK | DH_CAPTURE_STATUS_CUT_MASK)) ==
               DH_CAPTURE_STATUS_BUSY_MASK &&
               DH_FIELD_GET(status, DH_CAPTURE_STATUS_ENTRIES) < 16,
           "CAPTURE_STATUS 0x%08x right after a second START", status);
  status = capture_wait(limit);
  check_capture_done(5, status, "second START");
  compare_capture(5, first_decision_after(5, second, -1), DH_CAPTURE_ENTRIES, "second START");

  /* the end of a capture meeting a START. The edge at which a capture ends
     is found first, from CAPTURE_STATUS read every other edge after its
     last decision, at even offsets and then at odd ones. */
  int ender = 1, starter = 3, end_offset = -1, seen[2] = {-1, -1};
  for (int phase = 0; phase < 2; phase++) {
    long long begun = capture_start(ender, 0);
    int now = decisions_logged(ender), first_entry = first_decision_after(ender, begun, -1);
    if (first_entry < 0) first_entry = now;
    skip_events(first_entry + (int)DH_CAPTURE_ENTRIES - 1 - now);
    unsigned value;
    long long last = access_after(EVENT_DECISION, ender, 2 + phase, 0, DH_CAPTURE_STATUS, 0, 0xF, &value);
    int epoch, sre, sim, dre, dim;
    SW_CHECK(decision(ender, first_entry + (int)DH_CAPTURE_ENTRIES - 1, &epoch, &sre, &sim, &dre, &dim) == last,
             "channel %d: the capture's last decision is not at edge %lld", ender, last);
    for (int offset = 2 + phase; offset <= 24 && seen[phase] < 0; offset += 2) {
      if (offset > 2 + phase) value = read_at(last + offset, DH_CAPTURE_STATUS);
      if (!(value & DH_CAPTURE_STATUS_BUSY_MASK)) seen[phase] = offset;
    }
    check_capture_done(ender, capture_wait(limit), "capture before a meeting START");
  }
  if (seen[0] > 0 && seen[1] > 0) end_offset = (seen[0] < seen[1] ? seen[0] : seen[1]) - 2;
  printf("a capture ends %d edges after its last decision\n", end_offset);
  SW_CHECK(end_offset >= 2, "channel %d: the capture's end, %d edges after its last decision, cannot be met", ender,
           end_offset);
  if (end_offset >= 2) {
    long long begun = capture_start(ender, 0);
    int now = decisions_logged(ender), first_entry = first_decision_after(ender, begun, -1);
    if (first_entry < 0) first_entry = now;
    skip_events(first_entry + (int)DH_CAPTURE_ENTRIES - 1 - now);
    long long last = access_after(EVENT_DECISION, ender, end_offset, 1, DH_CAPTURE_CTRL,
                                  DH_FIELD_PREP(DH_CAPTURE_CTRL_CHANNEL, starter) | DH_CAPTURE_CTRL_START_MASK, 0xF, NULL);
    long long met = last + end_offset;
    status = capture_status();
    unsigned ender_status = reg_read(DH_CH_STATUS(ender)), starter_status = reg_read(DH_CH_STATUS(starter));
    printf("START at the end of a capture: CAPTURE_STATUS 0x%08x\n", status);
    SW_CHECK((status & (DH_CAPTURE_STATUS_BUSY_MASK | DH_CAPTURE_STATUS_DONE_MASK | DH_CAPTURE_STATUS_CUT_MASK)) ==
                 DH_CAPTURE_STATUS_BUSY_MASK &&
                 DH_FIELD_GET(status, DH_CAPTURE_STATUS_ENTRIES) < 16,
             "START meeting the end of a capture: CAPTURE_STATUS 0x%08x", status);
    SW_CHECK((ender_status & DH_STATUS_CAPTURE_DONE_MASK) && !(starter_status & DH_STATUS_CAPTURE_DONE_MASK),
             "START meeting the end of a capture: CAPTURE_DONE of channel %d %s, of channel %d %s", ender,
             ender_status & DH_STATUS_CAPTURE_DONE_MASK ? "set" : "clear", starter,
             starter_status & DH_STATUS_CAPTURE_DONE_MASK ? "set" : "clear");
    reg_write(DH_CH_STATUS(ender), DH_STATUS_CAPTURE_DONE_MASK);
    status = capture_wait(limit);
    check_capture_done(starter, status, "START meeting the end of a capture");
    compare_capture(starter, first_decision_after(starter, met, -1), DH_CAPTURE_ENTRIES,
                    "START meeting the end of a capture");
  }

  /* a restart of the captured channel cuts the capture short */
  int chan = 6;
  long long start = capture_start(chan, 0);
  for (int waited = 0; waited < 100000 && DH_FIELD_GET(capture_status(), DH_CAPTURE_STATUS_ENTRIES) < 1500;
       waited += 2000)
    wait_cycles(2000);
  int before = restarts_logged(chan);
  tb_source_stop(chan);
  tb_restart_stream(chan);
  restart_running = 1;
  channel_start(chan, &plans[chan], 3700, 0, 0);
  SW_CHECK(restarts_logged(chan) > before, "channel %d: no restart pulse", chan);
  wait_cycles(2000);
  status = capture_status();
  unsigned entries = DH_FIELD_GET(status, DH_CAPTURE_STATUS_ENTRIES);
  printf("capture cut by a restart: CAPTURE_STATUS 0x%08x\n", status);
  SW_CHECK((status & (DH_CAPTURE_STATUS_BUSY_MASK | DH_CAPTURE_STATUS_DONE_MASK | DH_CAPTURE_STATUS_CUT_MASK)) ==
               DH_CAPTURE_STATUS_CUT_MASK,
           "channel %d: CAPTURE_STATUS 0x%08x after a restart in mid-capture", chan, status);
  SW_CHECK(entries >= 1500 && entries < DH_CAPTURE_ENTRIES && entries % 2 == 0,
           "channel %d: ENTRIES %u after a restart in mid-capture", chan, entries);
  SW_CHECK(reg_read(DH_CH_STATUS(chan)) & DH_STATUS_CAPTURE_DONE_MASK, "channel %d: CAPTURE_DONE not set by the cut",
           chan);
  reg_write(DH_CH_STATUS(chan), DH_STATUS_CAPTURE_DONE_MASK);
  if (entries > 0 && entries <= DH_CAPTURE_ENTRIES)
    compare_capture(chan, first_decision_after(chan, start, -1), (int)entries, "capture cut by a restart");

  /* WAIT_LOCK: armed while EQ_DD is clear, taken from the first decision
     after it rises. With the loops open the equalizer posts good only in
     LMS, where the phase loop does not run, so OVERRIDE puts the channel in
     LMS first and EQ_DD rises with the reset thresholds. Every post then
     counts as bad with EXIT_LMS at 0 and as good with ENTER_LMS at its
     top. */
  chan = 4;
  reg_write(DH_CH_LOOPCTL(chan), DH_LOOPCTL_OVERRIDE_MASK | DH_FIELD_PREP(DH_LOOPCTL_EQ_MODE, DH_EQ_MODE_LMS));
  for (int waited = 0; waited < 50000 && !(reg_read(DH_CH_LOCK(chan)) & DH_LOCK_EQ_DD_MASK); waited += 500)
    wait_cycles(500);
  SW_CHECK(reg_read(DH_CH_LOCK(chan)) & DH_LOCK_EQ_DD_MASK,
           "channel %d: LOCK.EQ_DD did not rise in LMS with the loops open and the reset thresholds", chan);
  reg_write(DH_CH_EQ_THRESH(chan), 0);
  for (int waited = 0; waited < 50000 && (reg_read(DH_CH_LOCK(chan)) & DH_LOCK_EQ_DD_MASK); waited += 500)
    wait_cycles(500);
  SW_CHECK(!(reg_read(DH_CH_LOCK(chan)) & DH_LOCK_EQ_DD_MASK), "channel %d: LOCK.EQ_DD stays set with EXIT_LMS at 0",
           chan);
  start = capture_start(chan, 1);
  wait_cycles(20000);
  status = capture_status();
  SW_CHECK(status == DH_CAPTURE_STATUS_BUSY_MASK && !(reg_read(DH_CH_LOCK(chan)) & DH_LOCK_EQ_DD_MASK),
           "channel %d: CAPTURE_STATUS 0x%08x while waiting for EQ_DD", chan, status);
  reg_write(DH_CH_EQ_THRESH(chan), 0xFFFFFFFFu);
  long long clear_seen = 0, set_seen = -1;
  for (int polls = 0; polls < 20000 && set_seen < 0; polls++) {
    unsigned lock = reg_read(DH_CH_LOCK(chan));
    int write, addr, err, waits;
    long long at = last_access(&write, &addr, &err, &waits);
    if (lock & DH_LOCK_EQ_DD_MASK)
      set_seen = at;
    else
      clear_seen = at;
  }
  SW_CHECK(set_seen > 0, "channel %d: LOCK.EQ_DD did not rise with ENTER_LMS at 0xFFFF", chan);
  status = capture_wait(limit);
  check_capture_done(chan, status, "capture on lock");
  int first = first_decision_after(chan, start, -1);
  if (set_seen > 0) {
    /* A read shows LOCK from its setup cycle, one cycle behind the
       sequencer, so EQ_DD rose between these edges. */
    long long low = clear_seen - 4, high = set_seen - 1;
    int from = first_decision_after(chan, low, -1);
    int epoch, sre, sim, dre, dim;
    long long first_edge = from >= 0 ? decision(chan, from, &epoch, &sre, &sim, &dre, &dim) : -1;
    printf("channel %d: EQ_DD rose between edges %lld and %lld, first decision after it at %lld\n", chan, low, high,
           first_edge);
    if (from >= 0) decision(chan, from, &epoch, &sre, &sim, &dre, &dim);
    first = from >= 0 && reg_read(DH_CAPTURE_ENTRY(0)) == capture_entry(sre, sim) ? from : -1;
    if (first < 0) {
      /* where the capture did start, for the report */
      int found = -1;
      for (int k = from - 200 < 0 ? 0 : from - 200; k < from + 200 && k + 16 < decisions_logged(chan) && found < 0; k++) {
        int match = 1;
        for (int n = 0; n < 16 && match; n++) {
          decision(chan, k + n, &epoch, &sre, &sim, &dre, &dim);
          match = reg_read(DH_CAPTURE_ENTRY(n)) == capture_entry(sre, sim);
        }
        if (match) found = k;
      }
      long long found_edge = found >= 0 ? decision(chan, found, &epoch, &sre, &sim, &dre, &dim) : -1;
      SW_CHECK(0, "channel %d: capture on lock starts at decision %d (edge %lld), the first after EQ_DD rose is %d "
               "(edge %lld)", chan, found, found_edge, from, first_edge);
      if (found >= 0) first = found;
    }
  }
  compare_capture(chan, first, DH_CAPTURE_ENTRIES, "capture on lock");
  reg_write(DH_CH_EQ_THRESH(chan), DH_CH_EQ_THRESH_RESET);
  reg_write(DH_CH_LOOPCTL(chan), DH_LOOPCTL_OVERRIDE_MASK);
  log_events(0);
  log_decisions(0);
}

/* INTERRUPT */
/* Edge of the first o_irq change to level at or after edge from; -1 if none */
static long long irq_edge_after(long long from, int level) {
  for (int i = 0; i < irq_changes(); i++) {
    int value;
    long long edge = irq_change(i, &value);
    if (edge >= from && value == level) return edge;
  }
  return -1;
}

/* IN_DROP of idle channel 0: STATUS is set 3 edges after the beat, o_irq
   follows one edge later, a W1C or an IRQ_ENABLE write moves o_irq one edge
   after the write, and reads show the setup cycle's value. */
static void check_irq_timing(void) {
  int chan = 0;
  unsigned value;
  reg_write(DH_CH_MODE(chan), DH_FIELD_PREP(DH_MODE_ORDER, 7));
  reg_write(DH_CH_IRQ_ENABLE(chan), DH_STATUS_IN_DROP_MASK);
  start_drops(chan, 3800);
  for (int offset = IN_DROP_DELAY; offset <= IN_DROP_DELAY + 1; offset++) {
    long long cleared = access_after(EVENT_BEAT, chan, 12, 1, DH_CH_STATUS(chan), DH_STATUS_ALL_MASK, 0xF, NULL);
    cleared += 12;
    long long beat = access_after(EVENT_BEAT, chan, offset, 0, DH_IRQ_SUMMARY, 0, 0xF, &value);
    wait_cycles(4);
    unsigned expected = offset > IN_DROP_DELAY ? 1u << chan : 0;
    SW_CHECK(value == expected, "beat at edge %lld, IRQ_SUMMARY read ending at %lld gave 0x%x, expected 0x%x", beat,
             beat + offset, value, expected);
    long long fall = irq_edge_after(cleared - 2, 0), rise = irq_edge_after(cleared, 1);
    printf("channel %d: W1C at edge %lld, o_irq fell at %lld; beat at %lld, o_irq rose at %lld\n", chan, cleared, fall,
           beat, rise);
    SW_CHECK(fall == cleared + 1, "W1C of IN_DROP at edge %lld, o_irq fell at edge %lld, expected %lld", cleared, fall,
             cleared + 1);
    SW_CHECK(rise == beat + IN_DROP_DELAY, "beat at edge %lld, o_irq rose at edge %lld, expected %lld", beat, rise,
             beat + IN_DROP_DELAY);
  }

  /* a masked bit raises nothing until its enable is written */
  reg_write(DH_CH_IRQ_ENABLE(chan), 0);
  long long masked = access_after(EVENT_BEAT, chan, 12, 1, DH_CH_STATUS(chan), DH_STATUS_ALL_MASK, 0xF, NULL);
  access_after(EVENT_BEAT, chan, 8, 0, DH_CH_STATUS(chan), 0, 0xF, &value);
  SW_CHECK(value == DH_STATUS_IN_DROP_MASK && reg_read(DH_IRQ_SUMMARY) == 0 && tb_irq() == 0,
           "channel %d: IN_DROP with its enable clear: STATUS 0x%08x, IRQ_SUMMARY 0x%x, o_irq %d", chan, value,
           reg_read(DH_IRQ_SUMMARY), tb_irq());
  SW_CHECK(irq_edge_after(masked + 13, 1) < 0, "o_irq rose with every enable clear");
  reg_write(DH_CH_IRQ_ENABLE(chan), DH_STATUS_IN_DROP_MASK);
  int write, addr, err, waits;
  long long enabled = last_access(&write, &addr, &err, &waits);
  wait_cycles(4);
  SW_CHECK(irq_edge_after(enabled, 1) == enabled + 1, "IRQ_ENABLE written at edge %lld, o_irq rose at %lld", enabled,
           irq_edge_after(enabled, 1));
  tb_source_stop(chan);
  wait_cycles(100);
  reg_write(DH_CH_STATUS(chan), DH_STATUS_ALL_MASK);
  wait_cycles(4);
  SW_CHECK(tb_irq() == 0 && reg_read(DH_IRQ_SUMMARY) == 0, "o_irq %d, IRQ_SUMMARY 0x%x after the last W1C", tb_irq(),
           reg_read(DH_IRQ_SUMMARY));
}

typedef struct {
  const char *name;
  unsigned mask;
} status_bit_t;

#define STATUS_BIT(name) {#name, DH_STATUS_##name##_MASK}
static const status_bit_t status_bits[] = {
    STATUS_BIT(IN_DROP),          STATUS_BIT(FIFO_ERR),          STATUS_BIT(NCO_CLAMP),
    STATUS_BIT(CONFIG_ERR),       STATUS_BIT(RING_DROP),         STATUS_BIT(RS_FAIL),
    STATUS_BIT(FRAME_LOCK_FALL),  STATUS_BIT(TS_LOCK_FALL),      STATUS_BIT(AGC_LOCK_RISE),
    STATUS_BIT(TIMING_LOCK_RISE), STATUS_BIT(CARRIER_LOCK_RISE), STATUS_BIT(EQ_DD_RISE),
    STATUS_BIT(FRAME_LOCK_RISE),  STATUS_BIT(TS_LOCK_RISE),      STATUS_BIT(AGC_LOCK_FALL),
    STATUS_BIT(TIMING_LOCK_FALL), STATUS_BIT(CARRIER_LOCK_FALL), STATUS_BIT(EQ_DD_FALL),
    STATUS_BIT(AUTO_RESTART),     STATUS_BIT(LOS),               STATUS_BIT(CAPTURE_DONE),
    STATUS_BIT(CNT_SAT),          STATUS_BIT(DEINT_LOST),
};

/* Sources raised on purpose, per channel. CNT_SAT needs 2^32 events and is
   not raised. */
static const unsigned irq_sources[PLAN_COUNT] = {
    DH_STATUS_IN_DROP_MASK,
    DH_STATUS_CONFIG_ERR_MASK | DH_STATUS_FRAME_LOCK_RISE_MASK | DH_STATUS_TS_LOCK_RISE_MASK |
        DH_STATUS_FRAME_LOCK_FALL_MASK | DH_STATUS_TS_LOCK_FALL_MASK | DH_STATUS_DEINT_LOST_MASK,
    DH_STATUS_FIFO_ERR_MASK,
    DH_STATUS_NCO_CLAMP_MASK,
    DH_STATUS_RS_FAIL_MASK,
    DH_STATUS_RING_DROP_MASK,
    DH_STATUS_AGC_LOCK_RISE_MASK | DH_STATUS_TIMING_LOCK_RISE_MASK | DH_STATUS_CARRIER_LOCK_RISE_MASK |
        DH_STATUS_EQ_DD_RISE_MASK | DH_STATUS_AGC_LOCK_FALL_MASK | DH_STATUS_TIMING_LOCK_FALL_MASK |
        DH_STATUS_CARRIER_LOCK_FALL_MASK | DH_STATUS_EQ_DD_FALL_MASK | DH_STATUS_AUTO_RESTART_MASK |
        DH_STATUS_LOS_MASK,
    DH_STATUS_CAPTURE_DONE_MASK,
};

static void describe_status(int chan, unsigned status) {
  printf("channel %d: STATUS 0x%08x:", chan, status);
  for (size_t i = 0; i < sizeof status_bits / sizeof status_bits[0]; i++)
    if (status & status_bits[i].mask) printf(" %s", status_bits[i].name);
  printf("\n");
}

/* Each raised bit alone enabled: IRQ_SUMMARY and o_irq follow it, and a W1C
   clears it and them. */
static void check_sources(int chan, unsigned status) {
  for (size_t i = 0; i < sizeof status_bits / sizeof status_bits[0]; i++) {
    unsigned mask = status_bits[i].mask;
    const char *name = status_bits[i].name;
    if (irq_sources[chan] & mask)
      SW_CHECK(status & mask, "channel %d: %s not set by its event", chan, name);
    if (!(status & mask)) continue;
    reg_write(DH_CH_IRQ_ENABLE(chan), mask);
    wait_cycles(2);
    unsigned summary = reg_read(DH_IRQ_SUMMARY);
    SW_CHECK(summary == 1u << chan && tb_irq(), "channel %d: %s enabled alone gives IRQ_SUMMARY 0x%x, o_irq %d", chan,
             name, summary, tb_irq());
    reg_write(DH_CH_STATUS(chan), mask);
    wait_cycles(2);
    unsigned after = reg_read(DH_CH_STATUS(chan));
    summary = reg_read(DH_IRQ_SUMMARY);
    SW_CHECK(!(after & mask) && summary == 0 && !tb_irq(), "channel %d: W1C of %s left STATUS 0x%08x, IRQ_SUMMARY 0x%x, "
             "o_irq %d", chan, name, after, summary, tb_irq());
    reg_write(DH_CH_IRQ_ENABLE(chan), 0);
  }
}

static void test_irq(long cycles) {
  plan_t plan64 = {DH_QAM64, 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0};
  plan_t plan256 = {DH_QAM256, 1, 6.92e6, 0, 0, 0, 6, 0, 0, 0};
  int err;
  need_alignment = 1;
  tb_sink_config(100, 1 << 5);
  log_events(1);
  check_irq_timing();

  /* IN_DROP once more, after the timing checks cleared it */
  tb_source_start(0, 0);
  wait_cycles(100);
  tb_source_stop(0);

  /* a start with a reserved order, then a valid one whose signal is lost
     once frame lock is up and the deinterleaver holds packets */
  reg_write(DH_CH_MODE(1), DH_FIELD_PREP(DH_MODE_ORDER, 5));
  reg_write(DH_CH_RATIO(1), plan_step(&plan256));
  reg_write(DH_CH_CTRL(1), DH_CTRL_ENABLE_MASK);
  reg_write(DH_CH_CTRL(1), 0);
  memset(&impairments, 0, sizeof impairments);
  impairments.slip_symbol = -1;
  impairments.los_start = 24000;
  impairments.los_length = 4000;
  use_impairments = 1;
  channel_start(1, &plan256, 3906, 0, 0);
  tb_allow_loss(1);

  /* a source that stops on a running channel */
  channel_start(2, &plan64, 3900, 0, 0);

  /* the timing loop closed on 16-QAM at the largest ratio and AGC
     setpoint, half a symbol off the strobes, so the detector starts near
     its limit and its first phase steps carry the advance past one output
     interval */
  plan_t plan16 = {DH_QAM16, 1, DH_RATIO_STEP_MAX * 16e6 / (2 * 16777216.0), 0, 0, 0, 6, 0, 0, 0};
  loopctl_at_start = DH_LOOPCTL_TIMING_ENABLE_MASK;
  channel_start(3, &plan16, 3901, 0, 0);
  reg_write(DH_CH_AGC(3), DH_FIELD_PREP(DH_AGC_SETPOINT, 0xFFFF) | DH_FIELD_PREP(DH_AGC_SHIFT, alignment.agc_shift));
  dh_tx_cfg_t late;
  dh_tx_defaults(&late);
  late.order = plan16.order;
  late.symbol_rate = plan_exact_baud(&plan16);
  late.timing_phase = open_loop_phase(&plan16) + 0.5;
  late.rolloff = 0.15;
  late.filter_slot = 0;
  late.seed = 3901;
  dh_tx_init(3, &late);

  /* an uncorrectable packet */
  memset(&impairments, 0, sizeof impairments);
  impairments.slip_symbol = -1;
  impairments.los_start = -1;
  impairments.error_count = 1;
  impairments.error_packet[0] = 44;
  impairments.error_bytes[0] = DH_RS_T + 1;
  use_impairments = 1;
  channel_start(4, &plan256, 3902, 0, 0);

  /* credit held until the ring drops */
  channel_start(5, &plan256, 3903, 1, 0);
  tb_hold_credit(5, 10 * (int)cycles);

  /* the sequencer with its reset settings; the signal is taken away once
     the AGC, timing, carrier and EQ_DD lock bits have all risen, or after
     30,000 symbols without them. Frame lock can come in constant modulus
     before the timing detector's first verdict, 8,192 on-time samples
     after the loop closes, and the channel then reaches EQ_DD in TRACK
     with LOCK.TIMING still clear. */
  sequencer_at_start = 1;
  channel_start(6, &plan64, 3904, 0, 0);
  tb_allow_loss(6);

  /* a capture */
  channel_start(7, &plan256, 3905, 0, 0);
  wait_cycles(20000);
  tb_source_stop(2);
  reg_write(DH_CAPTURE_CTRL, DH_FIELD_PREP(DH_CAPTURE_CTRL_CHANNEL, 7) | DH_CAPTURE_CTRL_START_MASK);

  /* until every source has had its chance */
  static const struct {
    int chan;
    unsigned mask;
  } awaited[] = {{7, DH_STATUS_CAPTURE_DONE_MASK}, {4, DH_STATUS_RS_FAIL_MASK}, {5, DH_STATUS_RING_DROP_MASK},
                 {1, DH_STATUS_DEINT_LOST_MASK},   {1, DH_STATUS_TS_LOCK_FALL_MASK}, {6, DH_STATUS_LOS_MASK},
                 {3, DH_STATUS_NCO_CLAMP_MASK}};
  const unsigned rises = DH_STATUS_AGC_LOCK_RISE_MASK | DH_STATUS_TIMING_LOCK_RISE_MASK |
                         DH_STATUS_CARRIER_LOCK_RISE_MASK | DH_STATUS_EQ_DD_RISE_MASK;
  long waited = 0;
  while (waited < 1700000 && (reg_read(DH_CH_STATUS(6)) & rises) != rises) {
    wait_cycles(10000);
    waited += 10000;
  }
  printf("channel 6: STATUS 0x%08x, LOCK 0x%08x after %ld cycles, signal taken away\n", reg_read(DH_CH_STATUS(6)),
         reg_read(DH_CH_LOCK(6)), waited);
  dh_tx_cfg_t silent;
  dh_tx_defaults(&silent);
  silent.order = plan64.order;
  silent.symbol_rate = plan_exact_baud(&plan64);
  silent.rolloff = 0.15;
  silent.filter_slot = 0;
  silent.level_dbfs = -150;
  silent.seed = 3907;
  dh_tx_init(6, &silent);
  for (size_t i = 0; i < sizeof awaited / sizeof awaited[0]; i++)
    while (waited < cycles - 100000 && !(reg_read(DH_CH_STATUS(awaited[i].chan)) & awaited[i].mask)) {
      wait_cycles(10000);
      waited += 10000;
    }
  printf("sources awaited for %ld cycles\n", waited);

  /* every channel still, then each raised bit on its own */
  for (int c = 0; c < channels; c++) {
    tb_source_stop(c);
    reg_access(1, DH_CH_CTRL(c), 0, &err);
  }
  wait_cycles(5000);
  for (int c = 0; c < channels; c++) reg_write(DH_CH_IRQ_ENABLE(c), 0);
  wait_cycles(2);
  SW_CHECK(reg_read(DH_IRQ_SUMMARY) == 0 && !tb_irq(), "IRQ_SUMMARY 0x%x, o_irq %d with every enable clear",
           reg_read(DH_IRQ_SUMMARY), tb_irq());
  for (int c = 0; c < channels; c++) {
    unsigned status = reg_read(DH_CH_STATUS(c));
    describe_status(c, status);
    check_sources(c, status);
  }
  log_events(0);
}

/* Returns 1 when the test name is one of this file's. */
static int regs_dispatch(const char *test, long cycles) {
  (void)cycles;
  if (!strcmp(test, "regmap"))
    test_regmap();
  else if (!strcmp(test, "counters"))
    test_counters(cycles);
  else if (!strcmp(test, "mer_register"))
    test_mer_register();
  else if (!strcmp(test, "capture"))
    test_capture(cycles);
  else if (!strcmp(test, "irq"))
    test_irq(cycles);
  else
    return 0;
  return 1;
}
