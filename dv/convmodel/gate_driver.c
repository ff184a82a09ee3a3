/* ============================================================================
 * gate_driver.c : closed-loop run of the C model on lane samples
 * ============================================================================ */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "chg_model.h"
#include "chg_regs.h"

#define MAX_WRITES 256
#define QUEUE_SIZE 512

/* ============================================================================
 * Lane file
 * ============================================================================ */

struct lane_file {
  int       lanes;
  int       width;
  long      words;
  int16_t  *record;
};

static int read_u16(const unsigned char *p) { return p[0] | (p[1] << 8); }

static void load_lanes(const char *path, struct lane_file *file)
{
  unsigned char header[16];
  size_t        count;
  FILE         *handle = fopen(path, "rb");

  if (!handle || fread(header, 1, sizeof header, handle) != sizeof header ||
      memcmp(header, "CHGL", 4) != 0 || read_u16(header + 4) != 1) {
    fprintf(stderr, "%s: not a binary lane file\n", path);
    exit(2);
  }
  file->lanes = read_u16(header + 6);
  file->width = read_u16(header + 8);
  file->words = (long)((uint32_t)read_u16(header + 12) | ((uint32_t)read_u16(header + 14) << 16));
  count = (size_t)file->words * (size_t)(file->lanes + 1);
  file->record = malloc(count * sizeof *file->record);
  if (!file->record || fread(file->record, sizeof *file->record, count, handle) != count) {
    fprintf(stderr, "%s: short file\n", path);
    exit(2);
  }
  fclose(handle);
}

static void save_lanes(const char *path, int lanes, int width, long words, const int16_t *record)
{
  unsigned char header[16] = { 'C', 'H', 'G', 'L', 1, 0 };
  FILE         *handle = fopen(path, "wb");

  header[6]  = (unsigned char)lanes;
  header[8]  = (unsigned char)width;
  header[12] = (unsigned char)(words & 0xFF);
  header[13] = (unsigned char)((words >> 8) & 0xFF);
  header[14] = (unsigned char)((words >> 16) & 0xFF);
  header[15] = (unsigned char)((words >> 24) & 0xFF);
  if (!handle || fwrite(header, 1, sizeof header, handle) != sizeof header ||
      fwrite(record, sizeof *record, (size_t)words * (size_t)(lanes + 1), handle)
        != (size_t)words * (size_t)(lanes + 1)) {
    fprintf(stderr, "%s: cannot write\n", path);
    exit(2);
  }
  fclose(handle);
}

/* ============================================================================
 * APB master
 * ============================================================================ */

struct access {
  int      write;
  unsigned addr;
  unsigned data;
};

struct apb {
  struct access queue[QUEUE_SIZE];
  int           head;
  int           tail;
  int           phase;     /* 0 idle, 1 setup, 2 access, 3 closing */
  unsigned      rdata;
  int           error;
  int           done;
};

static void apb_push(struct apb *bus, int write, unsigned addr, unsigned data)
{
  int next = (bus->tail + 1) % QUEUE_SIZE;

  if (next == bus->head) {
    fprintf(stderr, "APB queue full\n");
    exit(2);
  }
  bus->queue[bus->tail].write = write;
  bus->queue[bus->tail].addr  = addr;
  bus->queue[bus->tail].data  = data;
  bus->tail = next;
}

static int apb_idle(const struct apb *bus)
{
  return bus->phase == 0 && bus->head == bus->tail;
}

/* ============================================================================
 * Run state
 * ============================================================================ */

struct options {
  const char *input;
  const char *output;
  long        clocks;
  long        tail;
  int         enable;
  int         errors;
  int         writes;
  unsigned    write_addr[MAX_WRITES];
  unsigned    write_data[MAX_WRITES];
};

struct block_report {
  int       pending;
  int       reads;
  unsigned  verdict;
  unsigned  metric;
  unsigned  status;
  long      clock;
};

static void usage(void)
{
  fprintf(stderr,
          "usage: gate_driver LANES WIDTH COEF_W LANE_FILE [-w ADDR=DATA]... [-e] [-x]\n"
          "                   [-n CLOCKS] [-o OUTPUT_FILE] [-t TAIL_WORDS]\n");
  exit(2);
}

static void parse(int argc, char **argv, struct options *opt)
{
  int i;

  memset(opt, 0, sizeof *opt);
  opt->input = argv[4];
  for (i = 5; i < argc; i++) {
    if (!strcmp(argv[i], "-e")) {
      opt->enable = 1;
    } else if (!strcmp(argv[i], "-x")) {
      opt->errors = 1;
    } else if (!strcmp(argv[i], "-w") && i + 1 < argc && opt->writes < MAX_WRITES) {
      char *eq = strchr(argv[++i], '=');

      if (!eq)
        usage();
      opt->write_addr[opt->writes] = (unsigned)strtoul(argv[i], NULL, 0);
      opt->write_data[opt->writes] = (unsigned)strtoul(eq + 1, NULL, 0);
      opt->writes++;
    } else if (!strcmp(argv[i], "-n") && i + 1 < argc) {
      opt->clocks = strtol(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "-o") && i + 1 < argc) {
      opt->output = argv[++i];
    } else if (!strcmp(argv[i], "-t") && i + 1 < argc) {
      opt->tail = strtol(argv[++i], NULL, 0);
    } else {
      usage();
    }
  }
}

/* ============================================================================
 * Snapshot figures
 * ============================================================================ */

/* Leading-one factor c = P / 2^L(P), in floating point from the snapshot
 * sums. */
static double snapshot_factor(void *model, int lanes)
{
  int    n     = (int)chg_model_snap(model, 11, 0);
  double words = (double)(1L << n);
  double pw    = 0.0;
  int    lane, top = 0;

  for (lane = 0; lane < lanes; lane++) {
    double mean = (double)chg_model_snap(model, 0, lane) / words;

    pw += (double)chg_model_snap(model, 1, lane) - mean * mean * words;
  }
  pw /= lanes;
  if (pw <= 0.0)
    return 0.0;
  while (pw >= (double)(2ULL << top) && top < 62)
    top++;
  return pw / (double)(1ULL << top);
}

/* Errors of the last decided block, for the direction check and the noise
 * figures of the step analysis. */
static void print_errors(void *model, int lanes)
{
  static const char names[] = "KGSB";
  int field, lane;

  for (field = 0; field < 4; field++) {
    printf(" E%c", names[field]);
    for (lane = 0; lane < lanes; lane++)
      printf(" %d", chg_model_error(model, field, lane));
  }
  printf(" R");
  for (field = 0; field < 4; field++)
    printf(" %d", chg_model_state(model, 8 + field));
}

/* ============================================================================
 * Main loop
 * ============================================================================ */

int main(int argc, char **argv)
{
  struct options      opt;
  struct lane_file    file;
  struct apb          bus;
  struct block_report report;
  void               *model;
  int                 lanes, width, coef_w, data[CHG_MODEL_MAX_LANES];
  int                 out[CHG_MODEL_MAX_LANES];
  int                 tvalid, tuser, prdata, pready, pslverr, irq;
  int                 busy_before = 0, enable_sent = 0, i;
  long                clock, block = 0, kept = 0, stored = 0;
  int16_t            *tail = NULL;

  if (argc < 5)
    usage();
  lanes  = atoi(argv[1]);
  width  = atoi(argv[2]);
  coef_w = atoi(argv[3]);
  parse(argc, argv, &opt);
  load_lanes(opt.input, &file);
  if (file.lanes != lanes || file.width != width) {
    fprintf(stderr, "%s: lanes or width differ from the build\n", opt.input);
    return 2;
  }
  if (opt.clocks <= 0)
    opt.clocks = file.words;
  if (opt.output && opt.tail > 0) {
    tail = calloc((size_t)opt.tail * (size_t)(lanes + 1), sizeof *tail);
    if (!tail)
      return 2;
  }

  model = chg_model_new(lanes, width, coef_w);
  if (!model) {
    fprintf(stderr, "build %d/%d/%d not supported by the model\n", lanes, width, coef_w);
    return 2;
  }

  /* reset, then two edges through the synchronizer */
  memset(data, 0, sizeof data);
  chg_model_step(model, 0, 0, data, 0, 0, 0, 0, 0, 0, 0);
  chg_model_step(model, 1, 0, data, 0, 0, 0, 0, 0, 0, 0);
  chg_model_step(model, 1, 0, data, 0, 0, 0, 0, 0, 0, 0);

  memset(&bus, 0, sizeof bus);
  memset(&report, 0, sizeof report);
  for (i = 0; i < opt.writes; i++)
    apb_push(&bus, 1, opt.write_addr[i], opt.write_data[i]);

  for (clock = 0; clock < opt.clocks; clock++) {
    const int16_t *word = file.record + (size_t)(clock % file.words) * (size_t)(lanes + 1);
    int            psel = 0, penable = 0, pwrite = 0, busy;
    unsigned       paddr = 0, pwdata = 0;

    for (i = 0; i < lanes; i++)
      data[i] = word[i];

    /* bus phase presented this cycle */
    if (bus.phase == 0 && bus.head != bus.tail)
      bus.phase = 1;
    if (bus.phase) {
      const struct access *now = &bus.queue[bus.head];

      psel    = 1;
      penable = bus.phase >= 2;
      pwrite  = now->write;
      paddr   = now->addr;
      pwdata  = now->data;
    }

    chg_model_step(model, 1, 1, data, (uint16_t)word[lanes], psel, penable, pwrite,
                   (int)paddr, (int)pwdata, 0xF);
    chg_model_outputs(model, &tvalid, out, &tuser, &prdata, &pready, &pslverr, &irq);

    /* bus phase for the next cycle */
    if (bus.phase == 1) {
      bus.phase = 2;
    } else if (bus.phase == 2 && pready) {
      bus.rdata = (unsigned)prdata;
      bus.error = pslverr;
      bus.phase = 3;
    } else if (bus.phase == 3) {
      const struct access *now = &bus.queue[bus.head];

      if (now->write && bus.error)
        fprintf(stderr, "clock %ld: write 0x%03x refused\n", clock, now->addr);
      if (!now->write && report.pending) {
        if (now->addr == CHG_VERDICT)
          report.verdict = bus.rdata;
        else if (now->addr == CHG_METRIC)
          report.metric = bus.rdata;
        else if (now->addr == CHG_STATUS)
          report.status = bus.rdata;
        report.reads--;
      }
      bus.head  = (bus.head + 1) % QUEUE_SIZE;
      bus.phase = 0;
    }

    /* enable once the set-up writes are through */
    if (opt.enable && !enable_sent && apb_idle(&bus)) {
      apb_push(&bus, 1, CHG_CTRL, CHG_CTRL_ENABLE);
      enable_sent = 1;
    }

    /* block decided: read its verdict */
    busy = chg_model_state(model, 0);
    if (busy_before && !busy) {
      report.pending = 1;
      report.reads   = 3;
      report.clock   = clock + 1;
      apb_push(&bus, 0, CHG_VERDICT, 0);
      apb_push(&bus, 0, CHG_METRIC, 0);
      apb_push(&bus, 0, CHG_STATUS, 0);
    }
    busy_before = busy;

    if (report.pending && report.reads == 0) {
      int    field, lane;
      static const char names[] = "KGSB";

      printf("block %ld clock %ld verdict 0x%04x metric %u status 0x%06x c %.5f d %d",
             block, report.clock, report.verdict, report.metric, report.status,
             snapshot_factor(model, lanes), (int)chg_model_snap(model, 13, 0));
      for (field = 0; field < 4; field++) {
        printf(" A%c", names[field]);
        for (lane = 0; lane < lanes; lane++)
          printf(" %d", chg_model_bank(model, 0, lane, field));
      }
      for (field = 0; field < 4; field++) {
        printf(" N%c", names[field]);
        for (lane = 0; lane < lanes; lane++)
          printf(" %d", chg_model_bank(model, 1, lane, field));
      }
      if (opt.errors)
        print_errors(model, lanes);
      printf("\n");
      report.pending = 0;
      block++;
    }

    /* corrected words of the last stretch */
    if (tail && tvalid) {
      int16_t *slot = tail + (size_t)(stored % opt.tail) * (size_t)(lanes + 1);

      for (i = 0; i < lanes; i++)
        slot[i] = (int16_t)out[i];
      slot[lanes] = (int16_t)tuser;
      stored++;
    }
  }

  if (tail) {
    int16_t *ordered;
    long     first;

    kept    = stored < opt.tail ? stored : opt.tail;
    first   = stored - kept;
    ordered = malloc((size_t)kept * (size_t)(lanes + 1) * sizeof *ordered);
    if (!ordered)
      return 2;
    for (i = 0; i < kept; i++)
      memcpy(ordered + (size_t)i * (size_t)(lanes + 1),
             tail + (size_t)((first + i) % opt.tail) * (size_t)(lanes + 1),
             (size_t)(lanes + 1) * sizeof *ordered);
    save_lanes(opt.output, lanes, width, kept, ordered);
    free(ordered);
  }
  printf("end clock %ld blocks %ld tail %ld\n", opt.clocks, block, kept);

  chg_model_free(model);
  free(tail);
  free(file.record);
  return 0;
}
