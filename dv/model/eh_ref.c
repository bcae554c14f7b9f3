#include "eh_ref.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* SIZES AND ENCODINGS */
#define MAX_CLUSTERS 8
#define MAX_IO_PORTS 6
#define MAX_SLICES 2
#define SLICE_TRK 32 /* trackers of one slice */
#define MAX_TRK (MAX_SLICES * SLICE_TRK)
#define NUM_TXN 32
#define NUM_AXI_ID 16
#define LINE_BYTES 64
#define BEATS 4
#define BEAT_BYTES 16
#define NUM_SETS 4096 /* filter sets of one slice, half that in each of two */
#define HASH_LSB 12

enum { REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_WRITE_BACK, REQ_EVICT, REQ_ATOMIC };
enum { ATOM_ADD, ATOM_SWAP, ATOM_CAS, ATOM_SMIN, ATOM_SMAX, ATOM_UMIN, ATOM_UMAX };
enum { SNP_INV, SNP_UNIQUE, SNP_SHARED, SNP_FWD_SHARED, SNP_FWD_UNIQUE };
enum { RSPU_SNP_RESP, RSPU_COMP_ACK, RSPU_INV_ACK };
enum { RSPD_COMP, RSPD_DBID_RESP, RSPD_RETRY_ACK, RSPD_PCRD_GRANT, RSPD_INV_ACK };
enum { DATU_SNP_RESP_DATA, DATU_WRITE_DATA, DATU_ATOMIC_DATA, DATU_FWD_DATA };
enum { DATD_COMP_DATA, DATD_ATOMIC_DATA };
enum { CST_I, CST_SC, CST_UC, CST_UD };
enum { BURST_FIXED, BURST_INCR, BURST_WRAP };

/* holder state the home may have granted */
enum { ST_I, ST_S, ST_U };

static const char *const req_name[] = {"ReadShared", "ReadUnique", "CleanUnique",
                                       "WriteBack",  "Evict",      "Atomic"};
static const char *const snp_name[] = {"SnpInv", "SnpUnique", "SnpShared", "SnpFwdShared",
                                       "SnpFwdUnique"};
static const char *const st_name[] = {"I", "S", "U"};

/* LINE RECORDS */
typedef struct {
  uint8_t byte[LINE_BYTES];
  uint64_t known; /* bit per byte */
  uint8_t poison; /* bit per beat */
} line_value_t;

typedef struct {
  int used;
  uint32_t line;
  line_value_t mem;           /* memory image as the home left it */
  line_value_t val;           /* latest coherent value */
  uint8_t state[MAX_CLUSTERS];
  int owner;                  /* cluster granted U, or -1 */
  int owner_pending;          /* data of an ex-owner still in flight */
  uint8_t inv_due;            /* holders an I/O write that reached memory has yet to invalidate */
  int inv_due_cycle;
  uint8_t lost;               /* beats lost with a fenced owner, poisoned until written again */
  uint8_t poison_any;         /* beats that may or may not have been lost; the next sight decides */
  uint8_t evict_hang;         /* a hung cluster's Evict of the line was open, so the golden memory may see poison */
  int owner_return_cycle;     /* an owner's SnpRespData began while a partial I/O write waited, 0 if never */
  int grant_cycle;            /* last unique grant */
  int read_cycle;             /* last completion of a read-type request, 0 if none */
} line_t;

static line_t *line_table;
static uint32_t line_capacity;
static uint32_t line_count;

/* REQUESTS */
typedef struct {
  int valid;
  int opcode;
  uint32_t addr;
  int allow_retry;
  int atomic_op;
  int atomic_size;
  int htid;          /* bound tracker, or -1 */
  int cycle;         /* cycle the REQ was seen */
  int left_out;      /* Evict: a later transaction of the line has taken it as looked up */
  int left_out_htid;
  int left_out_cycle;
} request_t;

/* TRANSACTIONS */
enum { TK_UNKNOWN, TK_CLUSTER, TK_IO_READ, TK_IO_WRITE };

typedef struct {
  int open;
  int first_cycle;
  int line_known;
  uint32_t line;
  int kind;
  int req_cluster;
  int req_txn;
  int req_op;
  uint32_t req_addr;
  int atomic_op;
  int atomic_size;
  uint8_t snap[MAX_CLUSTERS];

  /* snoops */
  int8_t snp_op[MAX_CLUSTERS];
  uint8_t snp_was[MAX_CLUSTERS];
  uint8_t snp_done[MAX_CLUSTERS];
  uint8_t snp_resp[MAX_CLUSTERS];     /* SnpResp or InvAck seen */
  uint8_t snp_fwd[MAX_CLUSTERS];
  uint8_t snp_held[MAX_CLUSTERS];
  uint8_t snp_dirty[MAX_CLUSTERS];
  uint8_t snp_beats[MAX_CLUSTERS];    /* next data beat expected */
  uint8_t snp_pending[MAX_CLUSTERS];  /* the snoop took the owner's data in flight */
  uint8_t snp_owner_in[MAX_CLUSTERS]; /* the owner's answer has given the line back */
  line_value_t owner_before;          /* the line's value before the owner's answer */
  line_value_t snp_data[MAX_CLUSTERS];
  int fwd_state;
  uint8_t snp_proxy[MAX_CLUSTERS];    /* answered on behalf of a fenced cluster */
  int snp_any_held;                   /* an answer said held, or brought data */
  int broadcast;                      /* SnpUnique to every live cluster, for a set with an ERR way */
  int served_lost;                    /* data of a lost line went out poisoned without a memory read */
  int lost_write;                     /* wrote a lost line whole and poisoned, as its next access */
  int requester_fenced;               /* the requester hung, so the home closes this without it */
  int named_cluster;                  /* requester a SnpInv named, before the tracker is bound */
  int named_txn;
  int io_claim;                       /* SnpUnique for a partial I/O write, whose memory write must follow here */
  int inv_sent;                       /* SnpInv to clusters other than the requester */
  int invack_received;
  int invack_relayed;

  /* completion */
  int comp_count;
  int comp_kind;                      /* RSPD_COMP, RSPD_DBID_RESP or DATD_* + 8 */
  int comp_state;
  int ack_count;
  int compdata_beats;                 /* mask of beats sent */
  int compack;
  int granted;                        /* 0 none, 1 shared, 2 unique */
  int dbid;
  int wb_was_owner;
  int wd_beats;
  int still_valid;
  line_value_t wd;
  int operand;
  uint32_t operand_word[4];
  int atomic_applied;
  int atomic_err;
  uint8_t atomic_old[8];
  uint8_t atomic_old_poison;
  int atomic_out;

  /* memory */
  int ar;
  int r_beats;
  int aw;
  int aw_alone;                       /* the write opened the transaction */
  int w_beats;
  int b;
  int need_write;                     /* dirty data taken that memory must receive */
  line_value_t slot;
  uint8_t slot_source[BEATS];         /* 0 none, 1 memory, 2 cluster */

  /* I/O read */
  int io_r_beats;
  int io_r_expected;
} trk_t;

/* I/O WRITES AND READS */
typedef struct io_write {
  struct io_write *next;
  int port;
  int id;
  uint32_t line;
  uint8_t byte[LINE_BYTES];
  uint64_t mask;
} io_write_t;

typedef struct {
  uint32_t addr;
  int len;
  int size;
  int burst;
  int id;
  int beat;
  int seq;
  int illegal;  /* answered SLVERR by the port alone */
} axi_burst_t;

#define AXI_QUEUE 256

typedef struct {
  axi_burst_t aw[AXI_QUEUE];
  int aw_head, aw_tail;
  io_write_t *building;     /* entry collecting beats of the current line */
  int b_owed[NUM_AXI_ID];   /* bursts whose last W beat was seen, per ID */
  int aw_count[NUM_AXI_ID];
  int b_count[NUM_AXI_ID];
  uint32_t b_illegal[NUM_AXI_ID]; /* per owed B in order, bit 0 first */
  axi_burst_t ar[AXI_QUEUE];
  int ar_head, ar_tail;
  int seq;
} io_port_t;

/* MEMORY WRITES */
typedef struct {
  int htid;
  uint32_t addr;
  int len;
} mem_aw_t;

typedef struct {
  uint32_t word[4];
  int strb;
  int last;
  int user;
} mem_w_t;

#define MEM_QUEUE 512

/* MODEL STATE */
static int num_clusters = MAX_CLUSTERS;
static int num_io_ports = 2;
static int now;
static int verbose;
static int error_total;

static request_t requests[MAX_CLUSTERS][NUM_TXN];
static int num_slices = 1;
static int num_trk = SLICE_TRK;
static int credits_owed[MAX_CLUSTERS][MAX_SLICES]; /* protocol credits are per slice */
static int credits_held[MAX_CLUSTERS][MAX_SLICES];
static trk_t trk[MAX_TRK];

/*
 * Two slices: an AtomicData that waits in the link split for a DAT down credit while its htid serves a new
 * transaction. It must reach the cluster ahead of every later DAT down flit of its slice.
 */
#define MAX_PARKED MAX_TRK
static trk_t parked[MAX_PARKED];
static int parked_htid[MAX_PARKED];    /* -1 when the entry is free */
static int parked_cycle[MAX_PARKED];   /* cycle the htid was seen in use again */

static int dn_msg_htid[MAX_CLUSTERS];   /* DAT down message in progress, or -1 */
static int dn_msg_beats[MAX_CLUSTERS];

static mem_aw_t mem_aw_queue[MEM_QUEUE];
static int mem_aw_head, mem_aw_tail;
static mem_w_t mem_w_queue[MEM_QUEUE];
static int mem_w_head, mem_w_tail;
static int mem_w_beat;
static int mem_ar_open[MAX_TRK];
static uint32_t mem_ar_line[MAX_TRK];

static io_port_t io_ports[MAX_IO_PORTS];
static io_write_t *io_pending;

/* FENCING AND ERR WAYS */
static uint8_t hung_mask;       /* clusters that stopped; the home fences each one in time */
static int hang_due[MAX_CLUSTERS];
static uint8_t hang_pending;
static uint8_t err_set[NUM_SETS]; /* an uncorrectable error may have left an ERR way in the set */
static int err_fenced;          /* a cluster was fenced since software last cleared the ERR ways */

static int is_hung(int cluster) { return cluster >= 0 && cluster < MAX_CLUSTERS && ((hung_mask >> cluster) & 1); }

/* SLICES */
static int slice_of_line(uint32_t line) {
  uint32_t page = line >> (HASH_LSB - 6), parity = 0;
  if (num_slices == 1) return 0;
  while (page) {
    parity ^= page & 1;
    page >>= 1;
  }
  return (int)parity;
}

static int slice_of_htid(int htid) { return htid / SLICE_TRK; }

/* A set of one slice: its index in the slice, over the slice number. */
static int set_key(uint32_t line) {
  int sets = NUM_SETS / num_slices;
  return slice_of_line(line) * sets + (int)(line % (uint32_t)sets);
}

/* ERROR QUEUE */
#define ERROR_QUEUE 256
#define ERROR_TEXT 320

static char error_queue[ERROR_QUEUE][ERROR_TEXT];
static int error_head, error_tail;
static int call_errors;
static char error_out[ERROR_TEXT];

static void error_at(int cluster, int has_line, uint32_t line, const char *format, ...) {
  char text[ERROR_TEXT - 64];
  char cluster_text[12] = "-";
  char line_text[16] = "-";
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);

  error_total++;
  call_errors++;
  if (error_tail - error_head >= ERROR_QUEUE) return;
  if (cluster >= 0) snprintf(cluster_text, sizeof cluster_text, "%d", cluster);
  if (has_line) snprintf(line_text, sizeof line_text, "0x%07x", line);
  snprintf(error_queue[error_tail % ERROR_QUEUE], ERROR_TEXT, "cycle %d cluster %s line %s: %s", now,
           cluster_text, line_text, text);
  error_tail++;
}

#define ERR_LINE(cl, ln, ...) error_at((cl), 1, (ln), __VA_ARGS__)
#define ERR(cl, ...) error_at((cl), 0, 0, __VA_ARGS__)

static void trace(const char *format, ...) {
  va_list args;
  if (!verbose) return;
  printf("eh_ref %d: ", now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
}

int eh_ref_error_count(void) { return error_total; }

int eh_ref_pending_errors(void) { return error_tail - error_head; }

const char *eh_ref_next_error(void) {
  if (error_head == error_tail) return "";
  memcpy(error_out, error_queue[error_head % ERROR_QUEUE], ERROR_TEXT);
  error_head++;
  return error_out;
}

void eh_ref_set_verbose(int level) { verbose = level; }

/* LINE TABLE */
static uint32_t line_hash(uint32_t line) { return (line * 2654435761u) >> 7; }

static line_t *line_lookup(uint32_t line, int create) {
  uint32_t index;
  if (line_capacity == 0 || (create && (line_count + 1) * 2 > line_capacity)) {
    uint32_t old_capacity = line_capacity;
    line_t *old_table = line_table;
    uint32_t i;
    line_capacity = old_capacity ? old_capacity * 2 : 4096;
    line_table = (line_t *)calloc(line_capacity, sizeof *line_table);
    if (!line_table) {
      fprintf(stderr, "eh_ref: out of memory\n");
      exit(2);
    }
    for (i = 0; i < old_capacity; i++) {
      if (!old_table[i].used) continue;
      index = line_hash(old_table[i].line) & (line_capacity - 1);
      while (line_table[index].used) index = (index + 1) & (line_capacity - 1);
      line_table[index] = old_table[i];
    }
    free(old_table);
  }
  index = line_hash(line) & (line_capacity - 1);
  while (line_table[index].used) {
    if (line_table[index].line == line) return &line_table[index];
    index = (index + 1) & (line_capacity - 1);
  }
  if (!create) return NULL;
  memset(&line_table[index], 0, sizeof line_table[index]);
  line_table[index].used = 1;
  line_table[index].line = line;
  line_table[index].owner = -1;
  line_count++;
  return &line_table[index];
}

static line_t *line_get(uint32_t line) { return line_lookup(line & 0x3ffffffu, 1); }

static int value_known(const line_t *l) { return l->owner < 0 && !l->owner_pending; }

static uint64_t beat_bytes(uint8_t beats) {
  uint64_t mask = 0;
  int b;
  for (b = 0; b < BEATS; b++)
    if ((beats >> b) & 1) mask |= 0xffffull << (b * BEAT_BYTES);
  return mask;
}

/* the data of these beats is gone; every later copy must carry poison */
static void line_lose(line_t *l, uint8_t beats) {
  l->val.known &= ~beat_bytes(beats);
  l->val.poison |= beats;
  l->lost |= beats;
  l->poison_any &= (uint8_t)~beats;
}

/* whether these beats were lost depends on an order the ports do not show */
static void line_maybe_lost(line_t *l, uint8_t beats) {
  beats &= (uint8_t)~l->lost;
  l->val.known &= ~beat_bytes(beats);
  l->poison_any |= beats;
}

/* A beat seen with its poison settles an uncertain one. A beat settled as lost drops the value kept for a hung
   owner's open Evict, because that value is no longer the line's and no later copy carries it. */
static int poison_expected(line_t *l, int beat, int expected, int seen) {
  if ((l->poison_any >> beat) & 1) {
    l->poison_any &= (uint8_t)~(1u << beat);
    if (seen) {
      l->lost |= (uint8_t)(1u << beat);
      l->val.known &= ~beat_bytes((uint8_t)(1u << beat));
    }
    l->val.poison = (uint8_t)((l->val.poison & ~(1u << beat)) | ((seen ? 1u : 0u) << beat));
    return seen;
  }
  return expected;
}

static void value_from_words(line_value_t *v, int beat, const uint32_t *data, int poison) {
  int i;
  for (i = 0; i < BEAT_BYTES; i++) {
    v->byte[beat * BEAT_BYTES + i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  }
  v->known |= 0xffffull << (beat * BEAT_BYTES);
  v->poison = (uint8_t)((v->poison & ~(1u << beat)) | ((poison ? 1u : 0u) << beat));
}

/* compare one beat of data against known bytes of a value, returns the first differing byte or -1 */
static int beat_differs(const line_value_t *v, int beat, const uint32_t *data, uint32_t lanes) {
  int i;
  for (i = 0; i < BEAT_BYTES; i++) {
    int pos = beat * BEAT_BYTES + i;
    uint8_t got = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    if (!(lanes & (1u << i))) continue;
    if (!(v->known & (1ull << pos))) continue;
    if (v->byte[pos] != got) return i;
  }
  return -1;
}

static int value_differs(const line_value_t *a, const line_value_t *b) {
  int i;
  for (i = 0; i < LINE_BYTES; i++)
    if ((a->known & b->known & (1ull << i)) && a->byte[i] != b->byte[i]) return 1;
  return 0;
}

static uint8_t data_byte(const uint32_t *data, int i) { return (uint8_t)(data[i / 4] >> (8 * (i % 4))); }

static void check_single_writer(line_t *l, int cluster) {
  int c, unique = 0, shared = 0;
  for (c = 0; c < num_clusters; c++) {
    if (l->state[c] == ST_U) unique++;
    if (l->state[c] == ST_S) shared++;
  }
  if (unique > 1 || (unique == 1 && shared > 0))
    ERR_LINE(cluster, l->line, "line held unique by %d and shared by %d clusters at once", unique, shared);
}

static int evict_settle(line_t *l, int cluster, int htid);

/*
 * The line is used again while a holder has not been sent the SnpInv of an earlier I/O write. A holder with an
 * open Evict is not at fault on two slices, because the Evict was then looked up ahead of the write.
 */
static void inv_due_check(line_t *l, const char *what) {
  int c;
  if (!l->inv_due) return;
  for (c = 0; c < num_clusters; c++)
    if (((l->inv_due >> c) & 1) && !evict_settle(l, c, -1))
      ERR_LINE(c, l->line, "%s while cluster %d still holds the line that an I/O write replaced in cycle %d", what, c,
               l->inv_due_cycle);
  l->inv_due = 0;
}

/* TRANSACTION STATE */
static void trk_reset(trk_t *t) {
  memset(t, 0, sizeof *t);
  t->req_cluster = -1;
  t->req_op = -1;
  t->named_cluster = -1;
  memset(t->snp_op, -1, sizeof t->snp_op);
}

static void trk_open(int htid) {
  trk_t *t = &trk[htid];
  trk_reset(t);
  t->open = 1;
  t->first_cycle = now;
}

static void trk_set_line(trk_t *t, uint32_t line) {
  line_t *l;
  int htid = (int)(t - trk);
  if (slice_of_htid(htid) != slice_of_line(line))
    ERR_LINE(-1, line, "htid %d of slice %d serves a line of slice %d", htid, slice_of_htid(htid),
             slice_of_line(line));
  t->line_known = 1;
  t->line = line;
  l = line_get(line);
  memcpy(t->snap, l->state, sizeof t->snap);
}

static int snoops_done(const trk_t *t) {
  int c;
  for (c = 0; c < num_clusters; c++)
    if (t->snp_op[c] >= 0 && !t->snp_done[c]) return 0;
  return 1;
}

static int memory_done(const trk_t *t) {
  if (t->ar && t->r_beats < BEATS) return 0;
  if (t->aw && !t->b) return 0;
  if (t->need_write && !t->b) return 0;
  return 1;
}

static int completion_done(const trk_t *t) {
  if (t->requester_fenced) return 1;
  switch (t->req_op) {
    case REQ_READ_SHARED:
    case REQ_READ_UNIQUE:
    case REQ_CLEAN_UNIQUE:
      if (t->comp_count == 0 || !t->compack) return 0;
      if (t->comp_kind == 8 + DATD_COMP_DATA && t->compdata_beats != 0xf) return 0;
      return t->invack_relayed == t->ack_count;
    case REQ_WRITE_BACK:
      return t->dbid && t->wd_beats == BEATS;
    case REQ_EVICT:
      return t->comp_count > 0;
    case REQ_ATOMIC:
      return t->dbid && t->operand && t->atomic_out && (t->atomic_err || t->b);
    default:
      return 0;
  }
}

static int trk_done(const trk_t *t) {
  if (!snoops_done(t) || !memory_done(t) || t->io_claim) return 0;
  switch (t->kind) {
    case TK_CLUSTER: return completion_done(t);
    case TK_IO_READ: return t->io_r_expected > 0 && t->io_r_beats >= t->io_r_expected;
    case TK_IO_WRITE: return t->aw && t->b;
    default: return 1;
  }
}

static int atomic_waits_for_line(uint32_t line);
static void atomic_try_apply(int htid, trk_t *t);
static int others_hold(const line_t *l, int requester, int unique_only);
static int holder_unsettled(line_t *l, const trk_t *t, int htid, int requester, int unique_only);
static void proxy_answer(int htid, trk_t *t, int cluster);
static void broadcast_settle(trk_t *t);
static int unsent_to_hung(const trk_t *t);

/*
 * A transaction of unknown kind that only invalidated (SnpInv, SnpUnique) and read no memory is a victim or an
 * I/O write whose memory write has not started. It has nothing left to send once its answers and its write are
 * in, so it is closed then; a later message on its htid starts a new transaction.
 */
static int trk_victim_done(const trk_t *t) {
  int c, snooped = 0;
  if (t->kind != TK_UNKNOWN || !t->line_known || t->ar || t->broadcast) return 0;
  for (c = 0; c < num_clusters; c++) {
    if (t->snp_op[c] < 0) continue;
    if (t->snp_op[c] != SNP_INV && t->snp_op[c] != SNP_UNIQUE) return 0;
    snooped = 1;
  }
  if (!snooped || !snoops_done(t) || !memory_done(t) || t->io_claim) return 0;
  if (t->named_cluster >= 0) {
    const request_t *r = &requests[t->named_cluster][t->named_txn];
    if (r->valid && r->htid < 0) return 0;
  }
  return !atomic_waits_for_line(t->line);
}

static const char *trk_missing(const trk_t *t, char *buf, size_t size) {
  int c;
  size_t n = 0;
  buf[0] = 0;
  for (c = 0; c < num_clusters; c++)
    if (t->snp_op[c] >= 0 && !t->snp_done[c])
      n += (size_t)snprintf(buf + n, size - n, " answer to %s at cluster %d,", snp_name[t->snp_op[c]], c);
  if (t->ar && t->r_beats < BEATS && n < size) n += (size_t)snprintf(buf + n, size - n, " memory read data,");
  if ((t->aw || t->need_write) && !t->b && n < size)
    n += (size_t)snprintf(buf + n, size - n, " memory write and its response,");
  if (t->kind == TK_IO_READ && t->io_r_beats < t->io_r_expected && n < size)
    n += (size_t)snprintf(buf + n, size - n, " I/O read data,");
  if (t->io_claim && n < size)
    n += (size_t)snprintf(buf + n, size - n, " memory write of the partial I/O write its SnpUnique served,");
  if (t->kind == TK_CLUSTER && !completion_done(t) && n < size) {
    if (t->comp_count == 0 && !t->dbid)
      n += (size_t)snprintf(buf + n, size - n, " completion,");
    else if (t->req_op <= REQ_CLEAN_UNIQUE && !t->compack)
      n += (size_t)snprintf(buf + n, size - n, " CompAck,");
    if (t->req_op <= REQ_CLEAN_UNIQUE && t->invack_relayed != t->ack_count && n < size)
      n += (size_t)snprintf(buf + n, size - n, " %d of %d relayed InvAcks,", t->invack_relayed, t->ack_count);
    if (t->comp_kind == 8 + DATD_COMP_DATA && t->compdata_beats != 0xf && n < size)
      n += (size_t)snprintf(buf + n, size - n, " CompData beats,");
    if (t->req_op == REQ_WRITE_BACK && t->dbid && t->wd_beats < BEATS && n < size)
      n += (size_t)snprintf(buf + n, size - n, " WriteData,");
    if (t->req_op == REQ_ATOMIC && t->dbid && !t->operand && n < size)
      n += (size_t)snprintf(buf + n, size - n, " atomic operand,");
    if (t->req_op == REQ_ATOMIC && !t->atomic_out && n < size)
      n += (size_t)snprintf(buf + n, size - n, " AtomicData,");
  }
  if (n > 0) buf[n - 1] = 0;
  return buf;
}

/* a broadcast snoops every live cluster other than the requester with SnpUnique, the requester too for
   CleanUnique and Atomic */
static void check_broadcast(int htid, const trk_t *t) {
  int c;
  int with_requester = t->req_op == REQ_CLEAN_UNIQUE || t->req_op == REQ_ATOMIC;
  for (c = 0; c < num_clusters; c++) {
    int want = c != t->req_cluster || with_requester;
    if (is_hung(c)) continue;
    if (want && t->snp_op[c] != SNP_UNIQUE)
      ERR_LINE(c, t->line, "htid %d broadcast for %s from cluster %d: cluster %d got %s, expected SnpUnique", htid,
               req_name[t->req_op], t->req_cluster, c, t->snp_op[c] < 0 ? "no snoop" : snp_name[t->snp_op[c]]);
    if (!want && t->snp_op[c] >= 0)
      ERR_LINE(c, t->line, "htid %d broadcast for %s snooped its requester with %s", htid, req_name[t->req_op],
               snp_name[t->snp_op[c]]);
  }
}

/* snoop kinds the flow needs, from the holders when the transaction started */
static void check_flow(int htid, trk_t *t) {
  int c, requester = t->req_cluster;
  int plain_read = t->req_op == REQ_READ_UNIQUE ||
                   (t->req_op == REQ_CLEAN_UNIQUE && t->comp_kind == 8 + DATD_COMP_DATA);
  int forwarded = 0;

  if (t->broadcast) check_broadcast(htid, t);
  for (c = 0; c < num_clusters && !t->broadcast; c++) {
    int want = -1;
    if (is_hung(c)) {
      if (t->snp_op[c] >= SNP_FWD_SHARED) forwarded = 1;
      continue;
    }
    if (c == requester && t->req_op != REQ_ATOMIC) {
      if (t->snp_op[c] >= 0)
        ERR_LINE(c, t->line, "htid %d snooped its own requester with %s", htid, snp_name[t->snp_op[c]]);
      continue;
    }
    switch (t->req_op) {
      case REQ_READ_SHARED:
        if (t->snap[c] == ST_U) want = SNP_FWD_SHARED;
        break;
      case REQ_READ_UNIQUE:
      case REQ_CLEAN_UNIQUE:
        if (t->snap[c] == ST_U) want = SNP_FWD_UNIQUE;
        if (t->snap[c] == ST_S) want = SNP_INV;
        break;
      case REQ_ATOMIC:
        /* a misaligned atomic is answered with an error and snoops nobody */
        if (t->req_addr & (uint32_t)(t->atomic_size ? 7 : 3)) break;
        if (t->snap[c] == ST_U) want = SNP_UNIQUE;
        if (t->snap[c] == ST_S) want = SNP_INV;
        break;
      default:
        break;
    }
    if (t->snp_op[c] != want && !(want >= 0 && t->snp_op[c] < 0 && evict_settle(line_get(t->line), c, htid))) {
      ERR_LINE(c, t->line, "htid %d %s from cluster %d: expected %s to cluster %d (held %s), saw %s", htid,
               req_name[t->req_op], requester, want < 0 ? "no snoop" : snp_name[want], c, st_name[t->snap[c]],
               t->snp_op[c] < 0 ? "none" : snp_name[t->snp_op[c]]);
    }
    if (t->snp_op[c] >= SNP_FWD_SHARED && (t->snp_fwd[c] || t->snp_beats[c] == BEATS)) forwarded = 1;
  }

  for (c = 0; c < num_clusters; c++)
    if (t->snp_beats[c] == BEATS || t->snp_proxy[c]) forwarded = 1;
  if (t->req_op == REQ_READ_SHARED || plain_read) {
    if (!forwarded && !t->ar && !t->served_lost)
      ERR_LINE(requester, t->line, "htid %d %s answered with data but memory was never read", htid,
               req_name[t->req_op]);
  }
  if (t->req_op == REQ_READ_UNIQUE || t->req_op == REQ_CLEAN_UNIQUE) {
    if (t->ack_count < t->inv_sent || t->ack_count > t->inv_sent + unsent_to_hung(t))
      ERR_LINE(requester, t->line, "htid %d ack_count %d but %d SnpInv were sent to other clusters", htid,
               t->ack_count, t->inv_sent);
  }
  if ((t->req_op == REQ_WRITE_BACK || t->req_op == REQ_EVICT) && t->ar)
    ERR_LINE(requester, t->line, "htid %d %s read memory", htid, req_name[t->req_op]);
  if (t->req_op == REQ_WRITE_BACK && !t->still_valid && t->aw && !t->lost_write)
    ERR_LINE(requester, t->line, "htid %d WriteBack with stale data wrote memory", htid);
  if (t->req_op == REQ_WRITE_BACK && t->still_valid && !t->aw)
    ERR_LINE(requester, t->line, "htid %d WriteBack with valid data never wrote memory", htid);
  if (t->req_op == REQ_EVICT && t->aw && !t->lost_write)
    ERR_LINE(requester, t->line, "htid %d Evict wrote memory", htid);
}

/* a grant is checked once the transaction has sent and collected all its snoops, in whatever order */
static void grant_check(int htid, const trk_t *t) {
  line_t *l = line_get(t->line);
  int unique = t->granted == 2;
  int other = holder_unsettled(l, t, htid, t->req_cluster, !unique);
  if (other >= 0)
    ERR_LINE(t->req_cluster, t->line, "htid %d granted %s while cluster %d still holds the line %s without a snoop",
             htid, unique ? "unique" : "shared", other, st_name[l->state[other]]);
  check_single_writer(l, t->req_cluster);
}

static const char *trk_kind_name(const trk_t *t) {
  switch (t->kind) {
    case TK_CLUSTER: return req_name[t->req_op];
    case TK_IO_READ: return "I/O read";
    case TK_IO_WRITE: return "I/O write";
    default: return "home-internal or I/O";
  }
}

/* a snoop to a fenced cluster queued for its link is answered on its behalf without ever being sent */
static int unsent_to_hung(const trk_t *t) {
  int c, n = 0;
  for (c = 0; c < num_clusters; c++)
    if (is_hung(c) && c != t->req_cluster && t->snp_op[c] < 0) n++;
  return n;
}

static void trk_close(int htid, const char *why) {
  trk_t *t = &trk[htid];
  char missing[256];
  if (!t->open) return;
  if (!trk_done(t)) {
    ERR(t->req_cluster, "htid %d (line 0x%07x, opened cycle %d, %s) %s with%s outstanding", htid, t->line,
        t->first_cycle, trk_kind_name(t), why, trk_missing(t, missing, sizeof missing));
    if (t->kind == TK_CLUSTER && snoops_done(t) && t->comp_count) check_flow(htid, t);
  } else if (t->kind == TK_CLUSTER && !t->requester_fenced) {
    check_flow(htid, t);
  }
  if (t->granted && snoops_done(t) && !t->requester_fenced) grant_check(htid, t);
  if (t->ar && t->r_beats < BEATS) mem_ar_open[htid] = 0;
  trace("htid %d closed (%s)", htid, why);
  trk_reset(t);
}

/* an Atomic whose AtomicData alone is missing, and whose old value is settled */
static int atomic_data_waits(const trk_t *t) {
  if (t->kind != TK_CLUSTER || t->req_op != REQ_ATOMIC || t->requester_fenced) return 0;
  if (!snoops_done(t) || !memory_done(t) || t->io_claim) return 0;
  return t->dbid && t->operand && t->atomic_applied && !t->atomic_out && (t->atomic_err || t->b);
}

/*
 * An htid is seen serving a new transaction. On two slices the slice may have closed the old one once the split
 * took its AtomicData, which can still wait there for a cluster credit, so that record is parked, not closed.
 */
static void trk_reuse(int htid) {
  trk_t *t = &trk[htid];
  int p;

  /* a misaligned atomic is settled as an error without the line, which its AtomicData would otherwise show */
  if (num_slices > 1 && t->open && t->kind == TK_CLUSTER && t->req_op == REQ_ATOMIC && t->operand &&
      (t->req_addr & (uint32_t)(t->atomic_size ? 7 : 3)))
    atomic_try_apply(htid, t);
  if (num_slices > 1 && t->open && atomic_data_waits(t)) {
    p = 0;
    while (p < MAX_PARKED && parked_htid[p] >= 0) p++;
    if (p < MAX_PARKED) {
      parked[p] = *t;
      parked_htid[p] = htid;
      parked_cycle[p] = now;
      trace("htid %d used again while its AtomicData to cluster %d waits in the split", htid, t->req_cluster);
      trk_reset(t);
      return;
    }
    ERR(t->req_cluster, "more than %d AtomicData messages wait in the link split", MAX_PARKED);
  }
  trk_close(htid, "reused");
}

static int parked_find(int cluster, int txn, int htid) {
  int p;
  for (p = 0; p < MAX_PARKED; p++)
    if (parked_htid[p] == htid && parked[p].req_cluster == cluster && parked[p].req_txn == txn) return p;
  return -1;
}

/* a DAT down flit for a request seen after an AtomicData was parked must not overtake it */
static void parked_order_check(int cluster, int txn, int htid, const char *what) {
  const request_t *r = &requests[cluster][txn];
  int p;
  if (!r->valid) return;
  for (p = 0; p < MAX_PARKED; p++) {
    if (parked_htid[p] < 0 || parked[p].req_cluster != cluster) continue;
    if (slice_of_htid(parked_htid[p]) != slice_of_htid(htid) || r->cycle < parked_cycle[p]) continue;
    ERR_LINE(cluster, r->addr >> 6,
             "%s htid %d for txn %d (requested cycle %d) overtook the AtomicData of htid %d txn %d, waiting in the "
             "split since cycle %d",
             what, htid, txn, r->cycle, parked_htid[p], parked[p].req_txn, parked_cycle[p]);
  }
}

/* the split discards what it holds for a fenced cluster */
static void parked_drop(int cluster) {
  int p;
  for (p = 0; p < MAX_PARKED; p++)
    if (parked_htid[p] >= 0 && parked[p].req_cluster == cluster) parked_htid[p] = -1;
}

static void trk_retire_if_done(int htid) {
  trk_t *t = &trk[htid];
  if (!t->open) return;
  if ((t->kind != TK_UNKNOWN && trk_done(t)) || trk_victim_done(t)) trk_close(htid, "closed");
}

/*
 * Find the transaction a message out of the home belongs to. A closed htid opens a new one. An open htid
 * whose record conflicts with the message is taken as reused: that is legal only if the old one was done.
 */
static trk_t *trk_for_output(int htid, int has_line, uint32_t line, int cluster, int txn) {
  trk_t *t = &trk[htid];
  int conflict = 0;
  /* a fenced requester's tracker ends without a message, so the next use of its htid shows it closed */
  if (t->open && t->requester_fenced && trk_done(t)) trk_close(htid, "closed by the fence");
  if (t->open) {
    if (has_line && t->line_known && t->line != line) conflict = 1;
    if (cluster >= 0 && t->kind == TK_CLUSTER && (t->req_cluster != cluster || t->req_txn != txn)) conflict = 1;
    if (cluster >= 0 && (t->kind == TK_IO_READ || t->kind == TK_IO_WRITE)) conflict = 1;
    if (cluster >= 0 && t->kind == TK_UNKNOWN && t->line_known && trk_done(t) && !t->ar && !t->broadcast &&
        (t->named_cluster != cluster || t->named_txn != txn))
      conflict = 1;
    if (conflict) trk_reuse(htid);
  }
  if (!t->open) trk_open(htid);
  if (has_line && !t->line_known) trk_set_line(t, line);
  return t;
}

/* a request that a SnpInv seemed to name was retried or bound elsewhere, so that tracker was not its own */
static void unname_request(int cluster, int txn, int except_htid) {
  int h;
  for (h = 0; h < MAX_TRK; h++) {
    if (h == except_htid || !trk[h].open || trk[h].named_cluster != cluster || trk[h].named_txn != txn) continue;
    trk[h].named_cluster = -1;
    trk_retire_if_done(h);
  }
}

static int bind_request(int htid, trk_t *t, int cluster, int txn) {
  request_t *r = &requests[cluster][txn];
  uint32_t line = r->addr >> 6;
  if (t->kind == TK_CLUSTER) return 1;
  if (!r->valid) return 0;
  if (r->htid >= 0 && r->htid != htid) return 0;
  if (t->line_known && t->line != line) return 0;
  if (!t->line_known) trk_set_line(t, line);
  t->kind = TK_CLUSTER;
  t->req_cluster = cluster;
  t->req_txn = txn;
  t->req_op = r->opcode;
  t->req_addr = r->addr;
  t->atomic_op = r->atomic_op;
  t->atomic_size = r->atomic_size;
  r->htid = htid;
  t->requester_fenced = is_hung(cluster);
  unname_request(cluster, txn, htid);
  return 1;
}

static int atomic_waits_for_line(uint32_t line) {
  int c, x;
  for (c = 0; c < num_clusters; c++)
    for (x = 0; x < NUM_TXN; x++) {
      const request_t *r = &requests[c][x];
      if (r->valid && r->opcode == REQ_ATOMIC && r->htid < 0 && (r->addr >> 6) == line) return 1;
    }
  return 0;
}

static uint32_t axi_beat_addr(const axi_burst_t *b, int beat);
static uint32_t axi_lanes(const axi_burst_t *b, int beat);

/* bytes of a line that an accepted AXI burst writes */
static uint64_t burst_line_mask(const axi_burst_t *b, uint32_t line) {
  uint64_t mask = 0;
  int k;
  for (k = 0; k <= b->len; k++) {
    uint32_t addr = axi_beat_addr(b, k);
    if ((addr >> 6) != line) continue;
    mask |= (uint64_t)axi_lanes(b, k) << (addr & 0x30);
  }
  return mask;
}

/* an I/O write that covers the whole line is accepted and has not reached memory yet */
static int io_full_write_pending(uint32_t line) {
  const io_write_t *w;
  int p, k;
  for (w = io_pending; w; w = w->next)
    if (w->line == line && w->mask == ~0ull) return 1;
  for (p = 0; p < num_io_ports; p++) {
    const io_port_t *port = &io_ports[p];
    for (k = port->aw_head; k != port->aw_tail; k++)
      if (burst_line_mask(&port->aw[k % AXI_QUEUE], line) == ~0ull) return 1;
  }
  return 0;
}

static void request_done(int cluster, int txn, int htid) {
  request_t *r = &requests[cluster][txn];
  if (r->htid != htid) return;
  r->valid = 0;
  if (r->opcode <= REQ_CLEAN_UNIQUE) line_get(r->addr >> 6)->read_cycle = now;
}

/* EVICTS */
/* an Evict of the line that the cluster sent and that has had neither its Comp nor a RetryAck */
static request_t *evict_open(int cluster, uint32_t line) {
  int n;
  for (n = 0; n < NUM_TXN; n++) {
    request_t *r = &requests[cluster][n];
    if (r->valid && r->opcode == REQ_EVICT && (r->addr >> 6) == line) return r;
  }
  return NULL;
}

/*
 * The Evict's lookup takes the cluster out of the entry. On two slices its Comp can wait in the link split
 * while later transactions of the line are looked up, so every open one that has not snooped the cluster
 * takes it as not holding the line. One slice sends the Comp before a later lookup of the line, so there a
 * snapshot that still shows the cluster is a fault to report.
 */
static void evict_apply(line_t *l, int cluster) {
  int h, p;
  if (l->owner == cluster) l->owner = -1;
  l->state[cluster] = ST_I;
  l->inv_due &= (uint8_t)~(1u << cluster);
  if (num_slices == 1) return;
  for (h = 0; h < MAX_TRK; h++)
    if (trk[h].open && trk[h].line_known && trk[h].line == l->line && trk[h].snp_op[cluster] < 0)
      trk[h].snap[cluster] = ST_I;
  for (p = 0; p < MAX_PARKED; p++)
    if (parked_htid[p] >= 0 && parked[p].line == l->line && parked[p].snp_op[cluster] < 0)
      parked[p].snap[cluster] = ST_I;
}

/*
 * Two slices: a transaction of the line has finished its snoops without the cluster, or served the line as if
 * the cluster no longer owned it, while the cluster's Evict is open. The home may do so once the Evict has
 * been looked up, although the Comp still waits in the split, so the Evict is applied now. Its Comp must
 * still arrive, and a RetryAck for it would show that the cluster was left out of the entry too early.
 */
static int evict_settle(line_t *l, int cluster, int htid) {
  request_t *r;
  if (num_slices == 1 || cluster < 0 || is_hung(cluster)) return 0;
  r = evict_open(cluster, l->line);
  if (!r) return 0;
  if (!r->left_out) {
    r->left_out = 1;
    r->left_out_htid = htid;
    r->left_out_cycle = now;
    trace("cluster %d left out of line 0x%07x by htid %d while its Evict waits for the Comp", cluster, l->line, htid);
  }
  evict_apply(l, cluster);
  return 1;
}

/* a read-type request of another line of the set may have chosen this line as its victim */
static int victim_possible(const line_t *l) {
  int set = set_key(l->line);
  uint32_t x;
  int c, n;
  for (c = 0; c < num_clusters; c++)
    for (n = 0; n < NUM_TXN; n++) {
      const request_t *r = &requests[c][n];
      if (r->valid && r->opcode <= REQ_CLEAN_UNIQUE && (r->addr >> 6) != l->line && set_key(r->addr >> 6) == set)
        return 1;
    }
  for (x = 0; x < line_capacity; x++) {
    const line_t *y = &line_table[x];
    if (y->used && y->line != l->line && set_key(y->line) == set && y->read_cycle > 0 &&
        y->read_cycle >= l->grant_cycle)
      return 1;
  }
  return 0;
}

/* a partial I/O write of the line has all its data and has not reached memory */
static int io_partial_pending(uint32_t line) {
  const io_write_t *w;
  for (w = io_pending; w; w = w->next)
    if (w->line == line && w->mask != ~0ull) return 1;
  return 0;
}

/* SETUP */
static void io_clear(void) {
  io_write_t *w = io_pending, *next;
  int p;
  while (w) {
    next = w->next;
    free(w);
    w = next;
  }
  io_pending = NULL;
  for (p = 0; p < MAX_IO_PORTS; p++) {
    free(io_ports[p].building);
  }
  memset(io_ports, 0, sizeof io_ports);
}

void eh_ref_reset(void) {
  int h, c;
  memset(requests, 0, sizeof requests);
  memset(credits_owed, 0, sizeof credits_owed);
  memset(credits_held, 0, sizeof credits_held);
  for (h = 0; h < MAX_TRK; h++) trk_reset(&trk[h]);
  for (h = 0; h < MAX_PARKED; h++) parked_htid[h] = -1;
  for (c = 0; c < MAX_CLUSTERS; c++) {
    dn_msg_htid[c] = -1;
    dn_msg_beats[c] = 0;
  }
  mem_aw_head = mem_aw_tail = 0;
  mem_w_head = mem_w_tail = 0;
  mem_w_beat = 0;
  hung_mask = 0;
  hang_pending = 0;
  memset(err_set, 0, sizeof err_set);
  err_fenced = 0;
  memset(mem_ar_open, 0, sizeof mem_ar_open);
  io_clear();

  /* writes cut short by the reset leave memory unknown, so the model learns every line again */
  free(line_table);
  line_table = NULL;
  line_capacity = 0;
  line_count = 0;
}

void eh_ref_set_slices(int slices) {
  num_slices = slices == MAX_SLICES ? MAX_SLICES : 1;
  num_trk = num_slices * SLICE_TRK;
  eh_ref_reset();
}

void eh_ref_init(int clusters, int io_ports_count) {
  num_slices = 1;
  num_trk = SLICE_TRK;
  num_clusters = clusters < 1 ? 1 : clusters > MAX_CLUSTERS ? MAX_CLUSTERS : clusters;
  num_io_ports = io_ports_count < 0 ? 0 : io_ports_count > MAX_IO_PORTS ? MAX_IO_PORTS : io_ports_count;
  now = 0;
  error_total = 0;
  error_head = error_tail = 0;
  eh_ref_reset();
}

static void hang_apply(int cluster);

void eh_ref_cycle(int cycle) {
  int c;
  now = cycle;
  for (c = 0; c < MAX_CLUSTERS; c++)
    if (((hang_pending >> c) & 1) && now >= hang_due[c]) hang_apply(c);
}

/*
 * The testbench reports a cluster that stops. Its last flits may still be on the link in this cycle or the next,
 * so the stop takes effect two cycles later. From then the home may fence the cluster at any time, and the model
 * accepts the fence's outcome at once: its snoops are answered on its behalf, its own trackers need nothing more
 * from it, and its unique lines are lost.
 */
void eh_ref_hang(int cluster) {
  if (cluster < 0 || cluster >= num_clusters) return;
  hang_pending |= (uint8_t)(1u << cluster);
  hang_due[cluster] = now + 2;
}

/*
 * A completion or relayed InvAck of a hung cluster's ReadUnique or CleanUnique left the home before the fence, so
 * the lookup had already named the cluster the U owner. The line is lost even though the cluster never took it.
 */
static void hung_completion(int cluster, int txn_id) {
  const request_t *r = &requests[cluster][txn_id];
  if (!r->valid || (r->opcode != REQ_READ_UNIQUE && r->opcode != REQ_CLEAN_UNIQUE)) return;
  trace("completion of cluster %d txn %d left after its hang, line 0x%07x lost", cluster, txn_id, r->addr >> 6);
  line_lose(line_get(r->addr >> 6), 0xf);
}

/*
 * The Comp of a hung cluster's Evict left the home before the fence, so its lookup had already taken the cluster
 * out of the filter entry and the clean line in memory is current.
 */
static void hung_evict_completion(int cluster, int txn_id) {
  const request_t *r = &requests[cluster][txn_id];
  line_t *l;
  if (!r->valid || r->opcode != REQ_EVICT) return;
  l = line_get(r->addr >> 6);
  trace("Evict of cluster %d txn %d completed after its hang, line 0x%07x kept", cluster, txn_id, l->line);
  l->poison_any = 0;
  l->evict_hang = 0;
}

static void hang_apply(int cluster) {
  uint32_t x;
  int h, n;
  hang_pending &= (uint8_t)~(1u << cluster);
  hung_mask |= (uint8_t)(1u << cluster);
  err_fenced = 1;
  memset(credits_owed[cluster], 0, sizeof credits_owed[cluster]);
  memset(credits_held[cluster], 0, sizeof credits_held[cluster]);
  trace("cluster %d stopped, fence outcome applied", cluster);

  for (x = 0; x < line_capacity; x++) {
    line_t *l = &line_table[x];
    if (!l->used) continue;
    if (l->owner == cluster || l->state[cluster] == ST_U) {
      if (l->owner == cluster) l->owner = -1;

      /* An open Evict may be looked up before the fence and leave the line clean in memory, so only the next
       * sight or its Comp decides. The value is kept because the line is clean. */
      if (evict_open(cluster, l->line)) {
        l->poison_any |= (uint8_t)(0xfu & ~l->lost);
        l->evict_hang = 1;
      } else {
        line_lose(l, 0xf);
      }
    }
    l->state[cluster] = ST_I;
  }

  for (h = 0; h < MAX_TRK; h++) {
    trk_t *t = &trk[h];
    line_t *l;
    if (!t->open || !t->line_known) continue;
    l = line_get(t->line);
    if (t->snp_op[cluster] >= 0 && !t->snp_done[cluster]) proxy_answer(h, t, cluster);
    if (t->kind != TK_CLUSTER || t->req_cluster != cluster) continue;
    t->requester_fenced = 1;
    if (t->req_op == REQ_WRITE_BACK && t->dbid && t->wd_beats < BEATS) {
      if (t->wb_was_owner) {
        if (l->owner_pending > 0) l->owner_pending--;
        line_lose(l, 0xf);
        t->need_write = 1;
      } else if (err_set[set_key(t->line)]) {
        line_maybe_lost(l, 0xf);
      }
    }
    if ((t->req_op == REQ_READ_UNIQUE || t->req_op == REQ_CLEAN_UNIQUE) && !t->granted) {
      if (t->invack_relayed) line_lose(l, 0xf);
      else line_maybe_lost(l, 0xf);
    }
  }

  for (n = 0; n < NUM_TXN; n++) {
    request_t *r = &requests[cluster][n];
    if (r->valid && r->htid < 0 && (r->opcode == REQ_READ_UNIQUE || r->opcode == REQ_CLEAN_UNIQUE))
      line_maybe_lost(line_get(r->addr >> 6), 0xf);
  }
  if (dn_msg_htid[cluster] >= 0) dn_msg_htid[cluster] = -1;
  parked_drop(cluster);
}

/* re-admitted with an empty cache and nothing outstanding */
void eh_ref_readmit(int cluster) {
  uint32_t x;
  if (cluster < 0 || cluster >= num_clusters) return;
  hung_mask &= (uint8_t)~(1u << cluster);
  hang_pending &= (uint8_t)~(1u << cluster);
  memset(requests[cluster], 0, sizeof requests[cluster]);
  memset(credits_owed[cluster], 0, sizeof credits_owed[cluster]);
  memset(credits_held[cluster], 0, sizeof credits_held[cluster]);
  parked_drop(cluster);
  dn_msg_htid[cluster] = -1;
  dn_msg_beats[cluster] = 0;
  for (x = 0; x < line_capacity; x++)
    if (line_table[x].used) line_table[x].state[cluster] = ST_I;
  trace("cluster %d re-admitted", cluster);
}

void eh_ref_err_set(int set) { err_set[set & (NUM_SETS - 1)] = 1; }

void eh_ref_err_line(uint32_t line) { err_set[set_key(line & 0x3ffffffu)] = 1; }

/* the ERR ways stop counting as a fenced cluster's lines only at a clear started while none is fenced */
void eh_ref_err_clear(void) {
  memset(err_set, 0, sizeof err_set);
  if (!hung_mask) err_fenced = 0;
}

static int begin_call(void) {
  call_errors = 0;
  return 0;
}

static int cluster_ok(int cluster) {
  if (cluster >= 0 && cluster < num_clusters) return 1;
  ERR(-1, "message on cluster link %d, which does not exist", cluster);
  return 0;
}

/* REQ */
int eh_ref_req(int cluster, int opcode, int txn_id, uint32_t addr, int allow_retry, int atomic_op,
               int atomic_size) {
  request_t *r;
  int t;
  begin_call();
  if (!cluster_ok(cluster)) return call_errors;
  trace("REQ c%d %s txn %d addr 0x%08x retry %d", cluster, opcode <= REQ_ATOMIC ? req_name[opcode] : "?",
        txn_id, addr, allow_retry);
  if (opcode > REQ_ATOMIC) {
    ERR_LINE(cluster, addr >> 6, "request with unknown opcode %d", opcode);
    return call_errors;
  }
  r = &requests[cluster][txn_id & (NUM_TXN - 1)];
  if (r->valid) ERR_LINE(cluster, addr >> 6, "request reuses txn_id %d, which is still outstanding", txn_id);
  for (t = 0; t < NUM_TXN; t++) {
    request_t *o = &requests[cluster][t];
    if (o->valid && t != txn_id && (o->addr >> 6) == (addr >> 6))
      ERR_LINE(cluster, addr >> 6, "second outstanding request to one line (txn %d and %d)", t, txn_id);
  }
  if (!allow_retry) {
    int slice = slice_of_line(addr >> 6);
    if (credits_held[cluster][slice] == 0)
      ERR_LINE(cluster, addr >> 6, "request without allow_retry sent while holding no protocol credit of slice %d",
               slice);
    else
      credits_held[cluster][slice]--;
  }
  if (opcode != REQ_ATOMIC && (addr & 63))
    ERR_LINE(cluster, addr >> 6, "%s address 0x%08x is not line aligned", req_name[opcode], addr);
  memset(r, 0, sizeof *r);
  r->valid = 1;
  r->opcode = opcode;
  r->addr = addr;
  r->allow_retry = allow_retry;
  r->atomic_op = atomic_op;
  r->atomic_size = atomic_size;
  r->htid = -1;
  r->cycle = now;
  return call_errors;
}

/* SNP */
int eh_ref_snp(int cluster, int opcode, int htid, uint32_t line, int req_agent, int req_txn) {
  trk_t *t;
  line_t *l;
  begin_call();
  if (!cluster_ok(cluster)) return call_errors;
  line &= 0x3ffffffu;
  htid &= num_trk - 1;
  trace("SNP c%d %s htid %d line 0x%07x req %d/%d", cluster, opcode <= SNP_FWD_UNIQUE ? snp_name[opcode] : "?",
        htid, line, req_agent, req_txn);
  if (opcode > SNP_FWD_UNIQUE) {
    ERR_LINE(cluster, line, "snoop with unknown opcode %d", opcode);
    return call_errors;
  }

  t = trk_for_output(htid, 1, line, -1, 0);
  if (t->snp_op[cluster] >= 0) {
    if (trk_done(t)) {
      trk_close(htid, "reused");
      t = trk_for_output(htid, 1, line, -1, 0);
    } else {
      ERR_LINE(cluster, line, "htid %d sent a second snoop (%s) to one cluster", htid, snp_name[opcode]);
    }
  }

  /*
   * A forward names its requester, so it binds the tracker at once. A SnpInv names one only for ReadUnique and
   * CleanUnique, and the field is 0 otherwise, so a victim's SnpInv looks like one for cluster 0 txn 0. The name
   * is kept aside and the tracker is bound by the relayed InvAck or the completion.
   */
  if (req_agent >= 0 && req_agent < num_clusters && t->kind == TK_UNKNOWN) {
    request_t *r = &requests[req_agent][req_txn & (NUM_TXN - 1)];
    int waiting = r->valid && (r->addr >> 6) == line && r->htid < 0;
    if (waiting && opcode == SNP_FWD_SHARED && r->opcode == REQ_READ_SHARED)
      bind_request(htid, t, req_agent, req_txn & (NUM_TXN - 1));
    if (waiting && opcode == SNP_FWD_UNIQUE && (r->opcode == REQ_READ_UNIQUE || r->opcode == REQ_CLEAN_UNIQUE))
      bind_request(htid, t, req_agent, req_txn & (NUM_TXN - 1));
    if (opcode == SNP_INV && t->named_cluster < 0 && waiting && req_agent != cluster &&
        (r->opcode == REQ_READ_UNIQUE || r->opcode == REQ_CLEAN_UNIQUE)) {
      t->named_cluster = req_agent;
      t->named_txn = req_txn & (NUM_TXN - 1);
    }
  }
  if (t->kind == TK_UNKNOWN && cluster == t->named_cluster) t->named_cluster = -1;
  if ((opcode == SNP_FWD_SHARED || opcode == SNP_FWD_UNIQUE)) {
    if (t->kind != TK_CLUSTER || t->req_cluster != req_agent)
      ERR_LINE(cluster, line, "htid %d %s names requester %d/%d, which has no request to this line", htid,
               snp_name[opcode], req_agent, req_txn);
  }
  if (t->kind == TK_CLUSTER && cluster == t->req_cluster && t->req_op != REQ_ATOMIC &&
      !(opcode == SNP_UNIQUE && t->req_op == REQ_CLEAN_UNIQUE))
    ERR_LINE(cluster, line, "htid %d %s sent to its own requester", htid, snp_name[opcode]);

  l = line_get(line);
  t->snp_op[cluster] = (int8_t)opcode;
  t->snp_was[cluster] = l->state[cluster];

  /* SnpUnique reaches a cluster that is not the owner only in a broadcast. An atomic snoops its own
     requester when that cluster is the U owner. */
  if (opcode == SNP_UNIQUE && !is_hung(cluster) && !t->broadcast &&
      (l->state[cluster] != ST_U ||
       (t->kind == TK_CLUSTER && cluster == t->req_cluster && t->req_op != REQ_ATOMIC))) {
    t->broadcast = 1;
    if (!err_set[set_key(line)])
      ERR_LINE(cluster, line, "htid %d SnpUnique broadcast in set 0x%03x of slice %d, which holds no ERR way", htid,
               line % (uint32_t)(NUM_SETS / num_slices), slice_of_line(line));
  }
  /*
   * A SnpUnique to the owner while a partial I/O write of the line waits is that write's own snoop, so the
   * write must reach memory on this htid. A victim looks the same, so the rule is only applied where no read of
   * another line of the set has been open since the owner's grant.
   */
  if (opcode == SNP_UNIQUE && !t->broadcast && t->kind == TK_UNKNOWN && l->state[cluster] == ST_U &&
      io_partial_pending(line) && !victim_possible(l)) {
    t->io_claim = 1;
    trace("htid %d SnpUnique taken as the snoop of a partial I/O write", htid);
  }
  t->snp_beats[cluster] = 0;
  if (opcode == SNP_INV && cluster != t->req_cluster) t->inv_sent++;

  /* the home drops or downgrades the holder when it snoops */
  switch (opcode) {
    case SNP_INV:
      if (l->state[cluster] == ST_U && !io_full_write_pending(line) && !((l->inv_due >> cluster) & 1))
        ERR_LINE(cluster, line, "SnpInv sent to the unique owner, whose dirty data would be dropped");
      l->state[cluster] = ST_I;
      break;
    case SNP_UNIQUE:
    case SNP_FWD_UNIQUE:
      l->state[cluster] = ST_I;
      break;
    case SNP_SHARED:
    case SNP_FWD_SHARED:
      if (l->state[cluster] == ST_U) l->state[cluster] = ST_S;
      break;
    default:
      break;
  }
  if ((opcode == SNP_FWD_SHARED || opcode == SNP_FWD_UNIQUE) && t->snp_was[cluster] != ST_U && !is_hung(cluster))
    ERR_LINE(cluster, line, "htid %d %s to a cluster that does not own the line (held %s)", htid,
             snp_name[opcode], st_name[t->snp_was[cluster]]);
  if (opcode == SNP_INV || opcode == SNP_UNIQUE)
    l->inv_due &= (uint8_t)~(1u << cluster);
  else
    inv_due_check(l, snp_name[opcode]);

  /* a SnpInv answer carries no data, so the owner's copy is gone and a full-line I/O write replaces it */
  if (l->owner == cluster) {
    l->owner = -1;
    if (opcode != SNP_INV) {
      l->owner_pending++;
      t->snp_pending[cluster] = 1;
    }
  }
  if (is_hung(cluster)) proxy_answer(htid, t, cluster);
  return call_errors;
}

/* SNOOP ANSWERS */
/* the owner's copy is at the home; a forwarded line counts once its four beats are in, before the SnpResp */
static void owner_answered(trk_t *t, int cluster, const line_value_t *data) {
  line_t *l = line_get(t->line);
  if (t->snp_was[cluster] != ST_U || t->snp_owner_in[cluster]) return;
  t->snp_owner_in[cluster] = 1;
  if (t->snp_pending[cluster] && l->owner_pending > 0) l->owner_pending--;
  t->snp_pending[cluster] = 0;
  t->owner_before = l->val;
  if (data) {
    l->val = *data;
    l->lost = 0;
    l->poison_any = 0;
  }

  /* a fenced cluster's ReadUnique or CleanUnique may leave it the owner, and then the line is lost */
  if (t->requester_fenced && (t->req_op == REQ_READ_UNIQUE || t->req_op == REQ_CLEAN_UNIQUE))
    line_maybe_lost(l, 0xf);
}

/* a fenced cluster's pending snoop is answered on its behalf, and beats its owner never sent are lost */
static void proxy_answer(int htid, trk_t *t, int cluster) {
  line_t *l = line_get(t->line);
  int op = t->snp_op[cluster], got = t->snp_beats[cluster], b, i;
  if (t->snp_done[cluster]) return;
  if (op == SNP_INV && !t->snp_resp[cluster] && cluster != t->req_cluster) t->invack_received++;
  t->snp_resp[cluster] = 1;
  t->snp_done[cluster] = 1;
  t->snp_proxy[cluster] = 1;
  trace("htid %d snoop of fenced cluster %d answered on its behalf", htid, cluster);
  if (t->snp_was[cluster] != ST_U || op == SNP_INV) {
    broadcast_settle(t);
    return;
  }
  if (t->snp_pending[cluster] && l->owner_pending > 0) l->owner_pending--;
  t->snp_pending[cluster] = 0;
  t->snp_owner_in[cluster] = 1;

  /* Only a forward keeps the beats it received. A cut SnpRespData is written poisoned whole. */
  if (op == SNP_UNIQUE || op == SNP_SHARED) got = 0;
  for (b = 0; b < got && b < BEATS; b++) {
    for (i = 0; i < BEAT_BYTES; i++) l->val.byte[b * BEAT_BYTES + i] = t->snp_data[cluster].byte[b * BEAT_BYTES + i];
    l->val.known |= 0xffffull << (b * BEAT_BYTES);
    l->val.poison = (uint8_t)((l->val.poison & ~(1u << b)) | (t->snp_data[cluster].poison & (1u << b)));
  }
  /* a line that is all at the home completes the forward; a shared forward writes it as dirty */
  if (got < BEATS) {
    line_lose(l, (uint8_t)((0xfu << got) & 0xfu));
    t->need_write = 1;
  } else if (op == SNP_FWD_SHARED) {
    t->need_write = 1;
  }
  broadcast_settle(t);
}

/*
 * Once a cluster has been fenced, every ERR way may stand for one of its dirty lines, so a broadcast that finds
 * no live holder serves poison and writes poison until software clears the ERR ways.
 */
static void broadcast_settle(trk_t *t) {
  if (!t->broadcast || !snoops_done(t) || t->snp_any_held || !err_fenced) return;
  line_lose(line_get(t->line), 0xf);
  t->need_write = 1;
}

static void snoop_finish(int htid, trk_t *t, int cluster) {
  int op = t->snp_op[cluster];
  int has_data = t->snp_beats[cluster] == BEATS;
  if (t->snp_done[cluster]) return;
  if (op == SNP_INV) {
    if (!t->snp_resp[cluster]) return;
  } else if (op == SNP_UNIQUE || op == SNP_SHARED) {
    if (!t->snp_resp[cluster] && !has_data) return;
  } else {
    if (!t->snp_resp[cluster]) return;
    if (t->snp_fwd[cluster] && !has_data) return;
  }
  t->snp_done[cluster] = 1;
  if (has_data) t->snp_any_held = 1;
  owner_answered(t, cluster, has_data ? &t->snp_data[cluster] : NULL);
  broadcast_settle(t);
  if (has_data && op >= SNP_FWD_SHARED && t->snp_was[cluster] == ST_U && !t->snp_dirty[cluster] &&
      value_differs(&t->owner_before, &t->snp_data[cluster]))
    ERR_LINE(cluster, t->line, "htid %d FwdData from a clean owner differs from the line's last value", htid);
  if (has_data && op != SNP_FWD_UNIQUE && t->snp_was[cluster] == ST_U) t->need_write |= t->snp_dirty[cluster];
  /* an owner that answers a shared snoop without a copy keeps its presence, as the flows leave it */
  trace("htid %d snoop of cluster %d answered", htid, cluster);
}

int eh_ref_rsp_up(int cluster, int opcode, int htid, int held, int dirty, int fwd, int shared) {
  trk_t *t;
  begin_call();
  if (!cluster_ok(cluster)) return call_errors;
  htid &= num_trk - 1;
  t = &trk[htid];
  trace("RSPU c%d op %d htid %d held %d dirty %d fwd %d shared %d", cluster, opcode, htid, held, dirty, fwd,
        shared);
  if (!t->open) {
    ERR(cluster, "RSP up opcode %d for htid %d, which has no open transaction", opcode, htid);
    return call_errors;
  }
  switch (opcode) {
    case RSPU_COMP_ACK:
      if (t->kind != TK_CLUSTER || t->req_cluster != cluster || t->comp_count == 0 || t->req_op > REQ_CLEAN_UNIQUE) {
        ERR_LINE(cluster, t->line, "CompAck for htid %d, which sent this cluster no read completion", htid);
      } else if (t->compack) {
        ERR_LINE(cluster, t->line, "second CompAck for htid %d", htid);
      } else {
        if (t->comp_kind == 8 + DATD_COMP_DATA && t->compdata_beats != 0xf)
          ERR_LINE(cluster, t->line, "CompAck for htid %d before all CompData beats", htid);
        if (t->invack_relayed < t->ack_count)
          ERR_LINE(cluster, t->line, "CompAck for htid %d after %d of %d InvAcks", htid, t->invack_relayed,
                   t->ack_count);
        t->compack = 1;
        request_done(cluster, t->req_txn, htid);
      }
      break;
    case RSPU_INV_ACK:
      if (t->snp_op[cluster] != SNP_INV || t->snp_resp[cluster]) {
        ERR_LINE(cluster, t->line, "InvAck for htid %d, which has no SnpInv waiting at this cluster", htid);
        break;
      }
      t->snp_resp[cluster] = 1;
      t->snp_held[cluster] = (uint8_t)held;
      if (held) t->snp_any_held = 1;
      if (cluster != t->req_cluster) t->invack_received++;
      snoop_finish(htid, t, cluster);
      break;
    case RSPU_SNP_RESP:
      if (t->snp_op[cluster] < SNP_UNIQUE || t->snp_resp[cluster] ||
          (t->snp_op[cluster] <= SNP_SHARED && t->snp_beats[cluster] > 0)) {
        ERR_LINE(cluster, t->line, "SnpResp for htid %d, which has no snoop waiting for it at this cluster", htid);
        break;
      }
      if (t->snp_op[cluster] <= SNP_SHARED && (dirty || fwd))
        ERR_LINE(cluster, t->line, "SnpResp without data claims dirty %d fwd %d", dirty, fwd);
      t->snp_resp[cluster] = 1;
      t->snp_held[cluster] = (uint8_t)(held && shared);
      if (held) t->snp_any_held = 1;
      t->snp_fwd[cluster] = (uint8_t)fwd;
      if (t->snp_op[cluster] >= SNP_FWD_SHARED) t->snp_dirty[cluster] = (uint8_t)dirty;
      snoop_finish(htid, t, cluster);
      break;
    default:
      ERR(cluster, "RSP up with unknown opcode %d", opcode);
      break;
  }
  trk_retire_if_done(htid);
  return call_errors;
}

/* DAT UP */
static void atomic_try_apply(int htid, trk_t *t);

int eh_ref_dat_up(int cluster, int opcode, int htid, int beat, int state, int dirty, int shared,
                  int still_valid, int poison, const uint32_t *data) {
  trk_t *t;
  line_t *l;
  begin_call();
  if (!cluster_ok(cluster)) return call_errors;
  htid &= num_trk - 1;
  beat &= BEATS - 1;
  t = &trk[htid];
  trace("DATU c%d op %d htid %d beat %d state %d dirty %d sv %d poison %d data %08x", cluster, opcode, htid, beat,
        state, dirty, still_valid, poison, data[0]);
  if (!t->open) {
    ERR(cluster, "DAT up opcode %d for htid %d, which has no open transaction", opcode, htid);
    return call_errors;
  }
  l = line_get(t->line);
  switch (opcode) {
    case DATU_SNP_RESP_DATA:
    case DATU_FWD_DATA: {
      int fwd = opcode == DATU_FWD_DATA;
      int op = t->snp_op[cluster];
      int legal = fwd ? (op == SNP_FWD_SHARED || op == SNP_FWD_UNIQUE) : (op == SNP_UNIQUE || op == SNP_SHARED);
      if (!legal || t->snp_done[cluster] || (!fwd && t->snp_resp[cluster])) {
        ERR_LINE(cluster, t->line, "%s beat for htid %d, which has no snoop waiting for it at this cluster",
                 fwd ? "FwdData" : "SnpRespData", htid);
        break;
      }
      if (beat != t->snp_beats[cluster]) {
        ERR_LINE(cluster, t->line, "data beat %d for htid %d where beat %d was due", beat, htid,
                 t->snp_beats[cluster]);
      }
      if (t->snp_beats[cluster] == 0) t->snp_data[cluster] = l->val;
      if (!fwd && beat == 0 && op == SNP_UNIQUE && t->kind == TK_UNKNOWN && io_partial_pending(t->line))
        l->owner_return_cycle = now;
      value_from_words(&t->snp_data[cluster], beat, data, poison);
      t->slot_source[beat] = 2;
      value_from_words(&t->slot, beat, data, poison);
      if (fwd && beat == 0) t->fwd_state = state;
      if (!fwd) {
        t->snp_dirty[cluster] = (uint8_t)dirty;
        t->snp_held[cluster] = (uint8_t)shared;
      }
      if (t->snp_was[cluster] != ST_U && !fwd)
        ERR_LINE(cluster, t->line, "SnpRespData from a cluster that did not own the line");
      t->snp_beats[cluster]++;
      if (t->snp_beats[cluster] == BEATS) {
        if (fwd) owner_answered(t, cluster, &t->snp_data[cluster]);
        snoop_finish(htid, t, cluster);
      }
      break;
    }
    case DATU_WRITE_DATA:
      if (t->kind != TK_CLUSTER || t->req_cluster != cluster || t->req_op != REQ_WRITE_BACK || !t->dbid ||
          t->wd_beats >= BEATS) {
        ERR_LINE(cluster, t->line, "WriteData for htid %d, which did not ask this cluster for it", htid);
        break;
      }
      if (beat != t->wd_beats) ERR_LINE(cluster, t->line, "WriteData beat %d where %d was due", beat, t->wd_beats);
      if (t->wd_beats == 0) {
        t->still_valid = still_valid;
        t->wd = l->val;
        if (still_valid && !t->wb_was_owner)
          ERR_LINE(cluster, t->line, "WriteData still_valid from a cluster that had lost the line");
      } else if (t->still_valid != still_valid) {
        ERR_LINE(cluster, t->line, "still_valid changes inside one WriteData message");
      }
      value_from_words(&t->wd, beat, data, poison);
      value_from_words(&t->slot, beat, data, poison);
      t->slot_source[beat] = 2;
      t->wd_beats++;
      if (t->wd_beats == BEATS) {
        if (t->wb_was_owner && l->owner_pending > 0) l->owner_pending--;
        if (t->still_valid) {
          l->val = t->wd;
          l->lost = 0;
          l->poison_any = 0;
          t->need_write = 1;
        }
        request_done(cluster, t->req_txn, htid);
      }
      break;
    case DATU_ATOMIC_DATA:
      if (t->kind != TK_CLUSTER || t->req_cluster != cluster || t->req_op != REQ_ATOMIC || !t->dbid ||
          t->operand) {
        ERR_LINE(cluster, t->line, "atomic operand for htid %d, which did not ask this cluster for it", htid);
        break;
      }
      memcpy(t->operand_word, data, sizeof t->operand_word);
      t->operand = 1;
      break;
    default:
      ERR(cluster, "DAT up with unknown opcode %d", opcode);
      break;
  }
  trk_retire_if_done(htid);
  return call_errors;
}

/* GRANTS */
static int others_hold(const line_t *l, int requester, int unique_only) {
  int c;
  for (c = 0; c < num_clusters; c++) {
    if (c == requester) continue;
    if (l->state[c] == ST_U || (!unique_only && l->state[c] == ST_S)) return c;
  }
  return -1;
}

/* the first other holder, passing over each unsnooped one whose open Evict a two-slice home took as looked up */
static int holder_unsettled(line_t *l, const trk_t *t, int htid, int requester, int unique_only) {
  int c = others_hold(l, requester, unique_only);
  while (c >= 0 && t->snp_op[c] < 0 && evict_settle(l, c, htid)) c = others_hold(l, requester, unique_only);
  return c;
}

/* Comp may leave before the SnpInvs it counts, so the other holders are checked when the transaction closes */
static void grant(trk_t *t, int unique) {
  line_t *l = line_get(t->line);
  inv_due_check(l, "grant");
  if (unique) l->grant_cycle = now;
  l->state[t->req_cluster] = unique ? ST_U : ST_S;
  t->granted = unique ? 2 : 1;
}

static trk_t *completion_target(int cluster, int txn_id, int htid, const char *what) {
  request_t *r = &requests[cluster][txn_id & (NUM_TXN - 1)];
  trk_t *t = trk_for_output(htid, r->valid, r->addr >> 6, cluster, txn_id & (NUM_TXN - 1));
  if (!bind_request(htid, t, cluster, txn_id & (NUM_TXN - 1))) {
    ERR(cluster, "%s htid %d txn %d answers no outstanding request", what, htid, txn_id);
    return NULL;
  }
  if (t->req_cluster != cluster || t->req_txn != (txn_id & (NUM_TXN - 1))) {
    ERR(cluster, "%s htid %d txn %d, but the htid serves cluster %d txn %d", what, htid, txn_id, t->req_cluster,
        t->req_txn);
    return NULL;
  }
  return t;
}

/*
 * An open record of the Evict's line cannot be the Evict's own once it has snooped, because an Evict's tracker
 * never snoops. A memory read marks a later transaction only while a request that reads the line waits for
 * its tracker, so an Evict that reads memory on its own is still reported.
 */
static int serves_later_request(const trk_t *t, uint32_t line) {
  int c, n, p, k;
  for (c = 0; c < num_clusters; c++)
    if (t->snp_op[c] >= 0) return 1;
  if (!t->ar) return 0;

  for (c = 0; c < num_clusters; c++)
    for (n = 0; n < NUM_TXN; n++) {
      const request_t *r = &requests[c][n];
      if (r->valid && r->htid < 0 && r->opcode != REQ_WRITE_BACK && r->opcode != REQ_EVICT && (r->addr >> 6) == line)
        return 1;
    }
  for (p = 0; p < num_io_ports; p++) {
    const io_port_t *port = &io_ports[p];
    for (k = port->ar_head; k != port->ar_tail; k++) {
      const axi_burst_t *b = &port->ar[k % AXI_QUEUE];
      int beat;
      if (b->illegal) continue;
      for (beat = b->beat; beat <= b->len; beat++)
        if ((axi_beat_addr(b, beat) >> 6) == line) return 1;
    }
  }
  return 0;
}

/*
 * Two slices: the Comp of an Evict can wait in the link split after its tracker closed, so it may arrive
 * while its htid serves a later transaction, even one of the same line that has not yet shown its requester.
 */
static int evict_comp_late(int cluster, int txn_id, int htid, int state, int ack_count) {
  request_t *r = &requests[cluster][txn_id];
  trk_t *t = &trk[htid];
  uint32_t line = r->addr >> 6;
  if (num_slices == 1 || !r->valid || r->opcode != REQ_EVICT || !t->open) return 0;
  if (t->kind == TK_CLUSTER && t->req_cluster == cluster && t->req_txn == txn_id) return 0;
  if (t->kind == TK_UNKNOWN && !t->line_known) return 0;
  if (t->kind == TK_UNKNOWN && t->line == line && !serves_later_request(t, line)) return 0;

  trace("Comp of the Evict of cluster %d txn %d on htid %d, which serves a later transaction", cluster, txn_id,
        htid);
  if (slice_of_htid(htid) != slice_of_line(line))
    ERR_LINE(cluster, line, "Comp from slice %d for an Evict of slice %d", slice_of_htid(htid), slice_of_line(line));
  if (state != CST_I) ERR_LINE(cluster, line, "Comp for Evict carries state %d, not I", state);
  if (ack_count) ERR_LINE(cluster, line, "Comp for Evict carries ack_count %d", ack_count);
  evict_apply(line_get(line), cluster);
  r->valid = 0;
  return 1;
}

/* RSP DOWN */
int eh_ref_rsp_dn(int cluster, int opcode, int txn_id, int htid, int ack_count, int state) {
  trk_t *t;
  line_t *l;
  request_t *r;
  begin_call();
  if (!cluster_ok(cluster)) return call_errors;
  htid &= num_trk - 1;
  txn_id &= NUM_TXN - 1;
  trace("RSPD c%d op %d txn %d htid %d ack %d state %d", cluster, opcode, txn_id, htid, ack_count, state);
  r = &requests[cluster][txn_id];
  if (is_hung(cluster)) {
    if (opcode == RSPD_COMP || opcode == RSPD_INV_ACK) hung_completion(cluster, txn_id);
    if (opcode == RSPD_COMP) hung_evict_completion(cluster, txn_id);
    return call_errors;
  }

  switch (opcode) {
    case RSPD_RETRY_ACK:
      if (!r->valid || r->htid >= 0) {
        ERR(cluster, "RetryAck for txn %d, which has no request waiting for a tracker", txn_id);
      } else {
        if (!r->allow_retry) ERR_LINE(cluster, r->addr >> 6, "RetryAck for a request sent without allow_retry");
        if (r->left_out)
          ERR_LINE(cluster, r->addr >> 6,
                   "RetryAck for the Evict txn %d, which htid %d took as looked up when it left the cluster out in "
                   "cycle %d",
                   txn_id, r->left_out_htid, r->left_out_cycle);
        if (slice_of_htid(htid) != slice_of_line(r->addr >> 6))
          ERR_LINE(cluster, r->addr >> 6, "RetryAck from slice %d for a request of slice %d", slice_of_htid(htid),
                   slice_of_line(r->addr >> 6));
        r->valid = 0;
        credits_owed[cluster][slice_of_line(r->addr >> 6)]++;
        unname_request(cluster, txn_id, -1);
      }
      return call_errors;
    case RSPD_PCRD_GRANT:
      if (credits_owed[cluster][slice_of_htid(htid)] == 0) {
        ERR(cluster, "PCrdGrant of slice %d without a retried request of that slice owed a credit",
            slice_of_htid(htid));
      } else {
        credits_owed[cluster][slice_of_htid(htid)]--;
        credits_held[cluster][slice_of_htid(htid)]++;
      }
      return call_errors;
    case RSPD_INV_ACK:
      t = &trk[htid];
      if (t->open && t->kind == TK_UNKNOWN) bind_request(htid, t, cluster, txn_id);
      if (!t->open || t->kind != TK_CLUSTER || t->req_cluster != cluster || t->req_txn != txn_id) {
        ERR(cluster, "relayed InvAck htid %d txn %d for no transaction of this requester", htid, txn_id);
        return call_errors;
      }
      if (t->req_op != REQ_READ_UNIQUE && t->req_op != REQ_CLEAN_UNIQUE)
        ERR_LINE(cluster, t->line, "InvAck relayed for a %s", req_name[t->req_op]);
      t->invack_relayed++;
      if (t->invack_relayed > t->invack_received + unsent_to_hung(t))
        ERR_LINE(cluster, t->line, "htid %d relayed %d InvAcks but received %d from sharers", htid, t->invack_relayed,
                 t->invack_received);
      if (t->comp_count && t->invack_relayed > t->ack_count)
        ERR_LINE(cluster, t->line, "htid %d relayed %d InvAcks for ack_count %d", htid, t->invack_relayed,
                 t->ack_count);
      trk_retire_if_done(htid);
      return call_errors;
    case RSPD_COMP:
    case RSPD_DBID_RESP:
      break;
    default:
      ERR(cluster, "RSP down with unknown opcode %d", opcode);
      return call_errors;
  }

  if (opcode == RSPD_COMP && evict_comp_late(cluster, txn_id, htid, state, ack_count)) return call_errors;
  t = completion_target(cluster, txn_id, htid, opcode == RSPD_COMP ? "Comp" : "DBIDResp");
  if (!t) return call_errors;
  l = line_get(t->line);

  if (opcode == RSPD_COMP) {
    if (t->req_op != REQ_CLEAN_UNIQUE && t->req_op != REQ_EVICT) {
      ERR_LINE(cluster, t->line, "Comp answers a %s", req_name[t->req_op]);
      return call_errors;
    }
    if (t->comp_count++) {
      ERR_LINE(cluster, t->line, "second completion for htid %d", htid);
      return call_errors;
    }
    t->comp_kind = RSPD_COMP;
    t->comp_state = state;
    t->ack_count = ack_count;
    if (ack_count < t->invack_relayed)
      ERR_LINE(cluster, t->line, "htid %d ack_count %d after %d InvAcks were relayed", htid, ack_count,
               t->invack_relayed);
    if (t->req_op == REQ_CLEAN_UNIQUE) {
      if (state != CST_UC) ERR_LINE(cluster, t->line, "Comp for CleanUnique grants state %d, not UC", state);
      if (l->state[cluster] != ST_S)
        ERR_LINE(cluster, t->line, "Comp without data for a CleanUnique from a cluster that holds %s",
                 st_name[l->state[cluster]]);
      grant(t, 1);
      l->owner = cluster;
    } else {
      if (state != CST_I) ERR_LINE(cluster, t->line, "Comp for Evict carries state %d, not I", state);
      if (ack_count) ERR_LINE(cluster, t->line, "Comp for Evict carries ack_count %d", ack_count);

      /* The cluster drops its copy at this Comp, so no SnpInv of an earlier I/O write is owed to it. An Evict
         looked up ahead of the write is why that write never snooped it. */
      evict_apply(l, cluster);
      r->valid = 0;
    }
  } else {
    if (t->req_op != REQ_WRITE_BACK && t->req_op != REQ_ATOMIC) {
      ERR_LINE(cluster, t->line, "DBIDResp answers a %s", req_name[t->req_op]);
      return call_errors;
    }
    if (t->dbid++) {
      ERR_LINE(cluster, t->line, "second DBIDResp for htid %d", htid);
      return call_errors;
    }
    if (t->req_op == REQ_WRITE_BACK) {
      t->comp_count++;
      t->comp_kind = RSPD_DBID_RESP;
      t->wb_was_owner = l->state[cluster] == ST_U;
      if (l->owner == cluster) {
        l->owner = -1;
        l->owner_pending++;
      }
      l->state[cluster] = ST_I;
    }
  }
  trk_retire_if_done(htid);
  return call_errors;
}

/* ATOMICS */
static uint64_t bytes_to_u64(const uint8_t *p, int bytes) {
  uint64_t v = 0;
  int i;
  for (i = bytes - 1; i >= 0; i--) v = (v << 8) | p[i];
  return v;
}

static uint64_t atomic_compute(int op, int bytes, uint64_t old, uint64_t operand, uint64_t swap) {
  return eh_ref_atomic(op, bytes == 8, old, operand, swap);
}

static void atomic_try_apply(int htid, trk_t *t) {
  line_t *l;
  int bytes, offset, i, holder;
  uint64_t old, operand, swap, result;
  if (t->atomic_applied || !t->operand || !t->line_known) return;
  l = line_get(t->line);
  bytes = t->atomic_size ? 8 : 4;
  offset = (int)(t->req_addr & 63);
  if (t->req_addr & (uint32_t)(bytes - 1)) {
    t->atomic_applied = 1;
    t->atomic_err = 1;
    return;
  }
  if (l->owner >= 0 && t->snp_op[l->owner] < 0) evict_settle(l, l->owner, htid);
  if (!value_known(l) || ((l->val.known >> offset) & ((1ull << bytes) - 1)) != ((1ull << bytes) - 1)) return;
  holder = holder_unsettled(l, t, htid, -1, 0);
  if (holder >= 0)
    ERR_LINE(t->req_cluster, t->line, "htid %d atomic executes while cluster %d still holds the line %s", htid,
             holder, st_name[l->state[holder]]);
  t->atomic_applied = 1;
  memcpy(t->atomic_old, &l->val.byte[offset], (size_t)bytes);
  t->atomic_old_poison = (uint8_t)((l->val.poison >> (offset / BEAT_BYTES)) & 1);
  old = bytes_to_u64(&l->val.byte[offset], bytes);
  operand = bytes == 8 ? ((uint64_t)t->operand_word[1] << 32) | t->operand_word[0] : t->operand_word[0];
  swap = bytes == 8 ? ((uint64_t)t->operand_word[3] << 32) | t->operand_word[2] : t->operand_word[2];
  result = atomic_compute(t->atomic_op, bytes, old, operand, swap);
  for (i = 0; i < bytes; i++) l->val.byte[offset + i] = (uint8_t)(result >> (8 * i));
  t->need_write = 1;
  trace("htid %d atomic op %d old 0x%llx new 0x%llx", htid, t->atomic_op, (unsigned long long)old,
        (unsigned long long)result);
}

/* DAT DOWN */
int eh_ref_dat_dn(int cluster, int opcode, int txn_id, int htid, int beat, int state, int ack_count, int err,
                  int poison, const uint32_t *data) {
  trk_t *t;
  line_t *l;
  begin_call();
  if (!cluster_ok(cluster)) return call_errors;
  htid &= num_trk - 1;
  txn_id &= NUM_TXN - 1;
  beat &= BEATS - 1;
  trace("DATD c%d op %d txn %d htid %d beat %d state %d ack %d err %d poison %d data %08x", cluster, opcode, txn_id,
        htid, beat, state, ack_count, err, poison, data[0]);
  if (is_hung(cluster)) {
    if (opcode == DATD_COMP_DATA) hung_completion(cluster, txn_id);
    return call_errors;
  }

  if (dn_msg_htid[cluster] >= 0 && dn_msg_htid[cluster] != htid)
    ERR(cluster, "DAT down beat of htid %d inside the CompData of htid %d", htid, dn_msg_htid[cluster]);

  if (opcode == DATD_ATOMIC_DATA) {
    int bytes, i, p = num_slices > 1 ? parked_find(cluster, txn_id, htid) : -1;
    t = p >= 0 ? &parked[p] : completion_target(cluster, txn_id, htid, "AtomicData");
    if (!t) return call_errors;
    if (p < 0 && num_slices > 1) parked_order_check(cluster, txn_id, htid, "AtomicData");
    if (t->req_op != REQ_ATOMIC) {
      ERR_LINE(cluster, t->line, "AtomicData answers a %s", req_name[t->req_op]);
      return call_errors;
    }
    if (t->comp_count++) {
      ERR_LINE(cluster, t->line, "second AtomicData for htid %d", htid);
      return call_errors;
    }
    t->comp_kind = 8 + DATD_ATOMIC_DATA;
    t->atomic_out = 1;
    atomic_try_apply(htid, t);
    if (!t->atomic_applied) {
      ERR_LINE(cluster, t->line, "AtomicData for htid %d before the operand and the line were at the home", htid);
    } else if (err != t->atomic_err) {
      ERR_LINE(cluster, t->line, "AtomicData err %d, expected %d for address 0x%08x size %d", err, t->atomic_err,
               t->req_addr, t->atomic_size ? 8 : 4);
    } else if (!t->atomic_err) {
      bytes = t->atomic_size ? 8 : 4;
      for (i = 0; i < bytes; i++) {
        if (data_byte(data, i) != t->atomic_old[i]) {
          ERR_LINE(cluster, t->line, "AtomicData old value byte %d is 0x%02x, expected 0x%02x", i, data_byte(data, i),
                   t->atomic_old[i]);
          break;
        }
      }
      if (poison != t->atomic_old_poison)
        ERR_LINE(cluster, t->line, "AtomicData poison %d, expected %d", poison, t->atomic_old_poison);
    }
    requests[cluster][txn_id].valid = 0;
    if (p >= 0) {
      check_flow(htid, t);
      parked_htid[p] = -1;
    } else {
      trk_retire_if_done(htid);
    }
    return call_errors;
  }
  if (opcode != DATD_COMP_DATA) {
    ERR(cluster, "DAT down with unknown opcode %d", opcode);
    return call_errors;
  }

  /* COMPDATA */
  if (dn_msg_htid[cluster] != htid) {
    dn_msg_htid[cluster] = htid;
    dn_msg_beats[cluster] = 0;
    t = completion_target(cluster, txn_id, htid, "CompData");
    if (!t) return call_errors;
    if (num_slices > 1) parked_order_check(cluster, txn_id, htid, "CompData");
    l = line_get(t->line);
    if (t->req_op > REQ_CLEAN_UNIQUE) {
      ERR_LINE(cluster, t->line, "CompData answers a %s", req_name[t->req_op]);
      return call_errors;
    }
    if (t->comp_count++) {
      ERR_LINE(cluster, t->line, "second completion for htid %d", htid);
      return call_errors;
    }
    t->comp_kind = 8 + DATD_COMP_DATA;
    t->comp_state = state;
    t->ack_count = ack_count;
    if (ack_count < t->invack_relayed)
      ERR_LINE(cluster, t->line, "htid %d ack_count %d after %d InvAcks were relayed", htid, ack_count,
               t->invack_relayed);
    if (t->req_op == REQ_READ_SHARED) {
      if (state != CST_SC) ERR_LINE(cluster, t->line, "CompData for ReadShared grants state %d, not SC", state);
      if (ack_count) ERR_LINE(cluster, t->line, "CompData for ReadShared carries ack_count %d", ack_count);
      grant(t, 0);
    } else {
      int c, forwarded = -1;
      if (t->req_op == REQ_CLEAN_UNIQUE && l->state[cluster] == ST_S)
        ERR_LINE(cluster, t->line, "CompData for a CleanUnique from a cluster that still holds the line");
      for (c = 0; c < num_clusters; c++)
        if (t->snp_op[c] == SNP_FWD_UNIQUE && t->snp_beats[c] == BEATS) forwarded = c;
      if (forwarded >= 0 && !t->snp_proxy[forwarded] && state != t->fwd_state)
        ERR_LINE(cluster, t->line, "CompData state %d differs from the forwarded state %d", state, t->fwd_state);
      for (c = 0; c < num_clusters; c++)
        if (t->snp_proxy[c] && t->snp_op[c] == SNP_FWD_UNIQUE) forwarded = c;
      if (forwarded >= 0 && t->snp_proxy[forwarded] && state != CST_UC && state != CST_UD)
        ERR_LINE(cluster, t->line, "CompData after a fenced owner grants state %d, not UC or UD", state);
      if (forwarded < 0 && state != CST_UC)
        ERR_LINE(cluster, t->line, "CompData for %s from memory grants state %d, not UC", req_name[t->req_op],
                 state);
      grant(t, 1);
    }
  } else {
    t = &trk[htid];
    if (!t->open || t->kind != TK_CLUSTER) return call_errors;
    l = line_get(t->line);
    if (state != t->comp_state || ack_count != t->ack_count)
      ERR_LINE(cluster, t->line, "CompData state or ack_count changes between beats");
  }
  if (!t->open) return call_errors;

  /* data against the latest value */
  if (t->compdata_beats & (1 << beat)) ERR_LINE(cluster, t->line, "CompData beat %d sent twice", beat);
  t->compdata_beats |= 1 << beat;
  if (l->owner >= 0 && t->snp_op[l->owner] < 0) evict_settle(l, l->owner, htid);
  if (!value_known(l)) {
    ERR_LINE(cluster, t->line, "CompData beat %d while the latest data is still at an owner", beat);
  } else if (((l->lost | l->poison_any) >> beat) & 1) {
    int expected_poison = poison_expected(l, beat, (l->lost >> beat) & 1, poison);
    if (poison != expected_poison)
      ERR_LINE(cluster, t->line, "CompData beat %d poison %d, expected %d for a line lost with a fenced cluster",
               beat, poison, expected_poison);
    if (!t->slot_source[beat]) t->served_lost = 1;
    l->val.poison = (uint8_t)((l->val.poison & ~(1u << beat)) | ((unsigned)expected_poison << beat));
  } else {
    int expected_poison, differs = beat_differs(&l->val, beat, data, 0xffff);
    if (differs >= 0)
      ERR_LINE(cluster, t->line, "CompData beat %d byte %d is 0x%02x, expected 0x%02x", beat, differs,
               data_byte(data, beat * BEAT_BYTES + differs - beat * BEAT_BYTES),
               l->val.byte[beat * BEAT_BYTES + differs]);
    expected_poison = t->slot_source[beat] ? (t->slot.poison >> beat) & 1 : (l->val.poison >> beat) & 1;
    if (poison != expected_poison)
      ERR_LINE(cluster, t->line, "CompData beat %d poison %d, expected %d", beat, poison, expected_poison);
    value_from_words(&l->val, beat, data, expected_poison);
  }

  dn_msg_beats[cluster]++;
  if (dn_msg_beats[cluster] == BEATS) {
    dn_msg_htid[cluster] = -1;
    if (t->req_op != REQ_READ_SHARED) l->owner = cluster;
  }
  trk_retire_if_done(htid);
  return call_errors;
}

/* MEMORY READS */
int eh_ref_mem_ar(int id, uint32_t addr, int len, int size, int burst) {
  trk_t *t;
  uint32_t line = addr >> 6;
  begin_call();
  id &= num_trk - 1;
  trace("MEM AR id %d addr 0x%08x", id, addr);
  if ((addr & 63) || len != BEATS - 1 || size != 4 || burst != 1)
    ERR_LINE(-1, line, "memory read addr 0x%08x len %d size %d burst %d is not one whole line", addr, len, size,
             burst);
  if (mem_ar_open[id]) ERR_LINE(-1, line, "memory read id %d issued while its last read is open", id);
  t = trk_for_output(id, 1, line, -1, 0);
  if (t->ar) {
    trk_reuse(id);
    t = trk_for_output(id, 1, line, -1, 0);
  }
  t->ar = 1;
  t->r_beats = 0;
  mem_ar_open[id] = 1;
  mem_ar_line[id] = line;
  return call_errors;
}

int eh_ref_mem_r(int id, const uint32_t *data, int resp, int last, int user) {
  trk_t *t;
  line_t *l;
  int beat, poison, differs;
  begin_call();
  id &= num_trk - 1;
  trace("MEM R id %d resp %d last %d user %d data %08x", id, resp, last, user, data[0]);
  if (!mem_ar_open[id]) {
    ERR(-1, "memory read data for id %d, which has no read open", id);
    return call_errors;
  }
  t = &trk[id];
  l = line_get(mem_ar_line[id]);
  beat = t->r_beats;
  poison = user || resp >= 2;
  if (last != (beat == BEATS - 1)) ERR_LINE(-1, l->line, "memory RLAST %d on beat %d", last, beat);

  /* memory must return what the home last wrote */
  differs = beat_differs(&l->mem, beat, data, 0xffff);
  if (differs >= 0)
    ERR_LINE(-1, l->line, "memory read beat %d byte %d differs from the last data written to memory", beat, differs);
  {
    line_value_t fresh = l->mem;
    value_from_words(&fresh, beat, data, poison);
    l->mem = fresh;
  }
  /* A read started before the line was lost returns the old data, which no later copy may carry, so a lost
     beat learns neither value nor poison from it. */
  if (value_known(l) && !((l->lost >> beat) & 1)) {
    int i;
    int equal = beat_differs(&l->val, beat, data, 0xffff) < 0;
    for (i = 0; i < BEAT_BYTES; i++) {
      int pos = beat * BEAT_BYTES + i;
      if (!(l->val.known & (1ull << pos))) {
        l->val.byte[pos] = data_byte(data, i);
        l->val.known |= 1ull << pos;
      }
    }
    if (equal) l->val.poison = (uint8_t)((l->val.poison & ~(1u << beat)) | (poison << beat));
  }
  if (t->slot_source[beat] != 2) {
    value_from_words(&t->slot, beat, data, poison);
    t->slot_source[beat] = 1;
  }
  t->r_beats++;
  if (t->r_beats == BEATS) mem_ar_open[id] = 0;
  trk_retire_if_done(id);
  return call_errors;
}

/* I/O WRITE MATCHING */
static io_write_t *io_candidates(uint32_t line, io_write_t **out, int max) {
  io_write_t *w;
  int n = 0;
  for (w = io_pending; w && n < max; w = w->next) {
    io_write_t *e;
    int older_same_id = 0;
    if (w->line != line) continue;
    for (e = io_pending; e != w; e = e->next)
      if (e->line == line && e->port == w->port && e->id == w->id) older_same_id = 1;
    if (!older_same_id) out[n++] = w;
  }
  if (n < max) out[n] = NULL;
  return n ? out[0] : NULL;
}

static void io_remove(io_write_t *w) {
  io_write_t **p = &io_pending;
  while (*p && *p != w) p = &(*p)->next;
  if (*p) *p = w->next;
  free(w);
}

static int written_matches(const line_value_t *expected, const uint8_t *byte, uint64_t mask) {
  int i;
  for (i = 0; i < LINE_BYTES; i++)
    if ((mask & (1ull << i)) && (expected->known & (1ull << i)) && expected->byte[i] != byte[i]) return 0;
  return 1;
}

static void io_merge(const line_t *l, const io_write_t *w, line_value_t *merged) {
  int i;
  *merged = l->val;
  for (i = 0; i < LINE_BYTES; i++) {
    if (!(w->mask & (1ull << i))) continue;
    merged->byte[i] = w->byte[i];
    merged->known |= 1ull << i;
  }
  for (i = 0; i < BEATS; i++)
    if (((w->mask >> (i * BEAT_BYTES)) & 0xffff) == 0xffff) merged->poison &= (uint8_t)~(1u << i);
}

/* a partial I/O write that reached memory settles the SnpUnique that was sent for it */
static void io_claim_check(int htid, uint32_t line) {
  int h;
  for (h = 0; h < MAX_TRK; h++) {
    if (h == htid || !trk[h].open || !trk[h].io_claim || trk[h].line != line) continue;
    ERR_LINE(-1, line, "partial I/O write reached memory on id %d, but its SnpUnique went out on htid %d", htid, h);
    trk[h].io_claim = 0;
    trk_retire_if_done(h);
  }
  trk[htid].io_claim = 0;
}

/* MEMORY WRITES */
static uint8_t write_byte[LINE_BYTES];
static uint64_t write_mask;
static uint8_t write_poison;
static uint8_t write_beats_seen;

/* A SnpFwdUnique cut by the fence writes the line its CompData carried, and may do so after that grant. */
static int cut_forward_write(const trk_t *t, const line_t *l) {
  int c;
  if (!t->open || t->kind != TK_CLUSTER || t->granted != 2 || l->owner != t->req_cluster) return 0;
  for (c = 0; c < num_clusters; c++)
    if (t->snp_proxy[c] && t->snp_op[c] == SNP_FWD_UNIQUE) return 1;
  return 0;
}

static void memory_write_done(const mem_aw_t *aw) {
  trk_t *t = &trk[aw->htid];
  line_t *l = line_get(aw->addr >> 6);
  io_write_t *cand[16];
  line_value_t expected;
  int i, matched = 0, holder, io_read = t->open && t->kind == TK_IO_READ;
  /* the data of a lost beat written poisoned carries no meaning, and memory holds it from now on */
  uint64_t meaningless = beat_bytes((uint8_t)((l->lost | l->poison_any) & write_poison & write_beats_seen));
  /* the whole line written poisoned over a lost or uncertain line, as its next access */
  int lost_whole = (l->lost | l->poison_any) && write_poison == 0xf && write_beats_seen == 0xf;

  if (lost_whole) t->lost_write = 1;

  if (t->open && t->kind == TK_CLUSTER && t->req_op == REQ_ATOMIC) {
    atomic_try_apply(aw->htid, t);
    if (!t->atomic_applied)
      ERR_LINE(t->req_cluster, l->line, "htid %d atomic wrote memory before the operand and the line were in",
               aw->htid);
    if (t->atomic_err) ERR_LINE(t->req_cluster, l->line, "htid %d misaligned atomic wrote memory", aw->htid);
  }

  inv_due_check(l, "memory write");

  /* Only an I/O read sends SnpShared. Its write of the owner's dirty line must not be taken for an I/O write
     that strobes no byte, which would match any data. */
  for (i = 0; i < num_clusters && t->open && t->kind == TK_UNKNOWN; i++)
    if (t->snp_op[i] == SNP_SHARED) io_read = 1;

  /* an I/O write to this line, oldest per AXI ID first */
  if (!(t->open && t->kind == TK_CLUSTER) && !io_read && io_candidates(l->line, cand, 16)) {
    /* A run with no strobe set writes nothing of its own, so it would match any write. A write with bytes
       tries it last. */
    if (write_mask) {
      io_write_t *ordered[16];
      int n = 0, k;
      for (k = 0; k < 16 && cand[k]; k++)
        if (cand[k]->mask) ordered[n++] = cand[k];
      for (k = 0; k < 16 && cand[k]; k++)
        if (!cand[k]->mask) ordered[n++] = cand[k];
      for (k = 0; k < n; k++) cand[k] = ordered[k];
    }
    for (i = 0; i < 16 && cand[i] && !matched; i++) {
      io_merge(l, cand[i], &expected);
      if (!written_matches(&expected, write_byte, write_mask)) continue;
      if ((cand[i]->mask & ~write_mask) != 0) continue;
      matched = 1;

      /*
       * The write may reach memory while a SnpInv still waits for a snoop credit. Holders left then must be
       * invalidated before anything else uses the line. A whole-line write replaces an owner's copy.
       */
      for (holder = 0; holder < num_clusters; holder++) {
        if (l->state[holder] == ST_I) continue;
        if (l->state[holder] == ST_U && cand[i]->mask != ~0ull) {
          if (evict_settle(l, holder, aw->htid)) continue;
          ERR_LINE(holder, l->line, "partial I/O write reached memory while cluster %d still owns the line", holder);
        }
        l->inv_due |= (uint8_t)(1u << holder);
        l->inv_due_cycle = now;
      }
      if (cand[i]->mask == ~0ull && l->owner >= 0 && (l->inv_due >> l->owner) & 1) l->owner = -1;
      if (!value_known(l))
        ERR_LINE(-1, l->line, "I/O write reached memory while the latest data is still at an owner");
      trace("I/O write port %d id %d matched by htid %d", cand[i]->port, cand[i]->id, aw->htid);
      if (cand[i]->mask != ~0ull) io_claim_check(aw->htid, l->line);
      if (t->open && t->kind == TK_UNKNOWN) t->kind = TK_IO_WRITE;
      l->val = expected;
      l->lost &= (uint8_t)~((cand[i]->mask == ~0ull) ? 0xfu : 0u);
      l->poison_any &= (uint8_t)~((cand[i]->mask == ~0ull) ? 0xfu : 0u);
      io_remove(cand[i]);
    }
  }

  t->io_claim = 0;

  /* a reclaim of a fenced cluster's line is the one write that opens its own transaction */
  if (!matched && t->aw_alone && !lost_whole)
    ERR_LINE(-1, l->line, "memory write by htid %d, whose transaction had closed or never needed one", aw->htid);
  if (!matched) {
    if (!value_known(l) && !cut_forward_write(t, l)) {
      /* the poisoned write of a line lost with a fenced owner may follow the new owner's grant */
      if ((write_mask & ~meaningless) != 0)
        ERR_LINE(l->owner, l->line, "memory write by htid %d while the latest data is still at an owner", aw->htid);
    } else {
      for (i = 0; i < LINE_BYTES; i++) {
        if (!(write_mask & (1ull << i)) || !(l->val.known & (1ull << i)) || (meaningless & (1ull << i))) continue;
        if (l->val.byte[i] != write_byte[i]) {
          ERR_LINE(-1, l->line, "memory write by htid %d byte %d is 0x%02x, expected 0x%02x", aw->htid, i,
                   write_byte[i], l->val.byte[i]);
          break;
        }
      }
    }
  }

  /*
   * Poison travels per beat, and memory keeps it per byte. WUSER of a masked beat is the poison of the
   * bytes written, which are I/O data unless the line is lost, and the bytes left out keep theirs.
   */
  for (i = 0; i < BEATS; i++) {
    int expected_poison, whole = ((write_mask >> (i * BEAT_BYTES)) & 0xffff) == 0xffff;
    uint8_t kept = (uint8_t)(whole ? 0u : l->val.poison & (1u << i));
    if (!((write_beats_seen >> i) & 1)) continue;
    if ((l->lost >> i) & 1) l->val.poison |= (uint8_t)(1u << i);
    expected_poison = poison_expected(l, i, whole ? (l->val.poison >> i) & 1 : (l->lost >> i) & 1,
                                      (write_poison >> i) & 1);
    if (((write_poison >> i) & 1) != expected_poison)
      ERR_LINE(-1, l->line, "memory write by htid %d beat %d WUSER %d, expected %d", aw->htid, i,
               (write_poison >> i) & 1, expected_poison);
    l->val.poison |= kept;
  }
  for (i = 0; i < LINE_BYTES; i++) {
    if (!(write_mask & (1ull << i))) continue;
    l->mem.byte[i] = write_byte[i];
    l->mem.known |= 1ull << i;
    if (value_known(l) && (!(l->val.known & (1ull << i)) || (meaningless & (1ull << i)))) {
      l->val.byte[i] = write_byte[i];
      l->val.known |= 1ull << i;
    }
  }
  for (i = 0; i < BEATS; i++) {
    uint8_t kept = (uint8_t)(((write_mask >> (i * BEAT_BYTES)) & 0xffff) == 0xffff ? 0u : l->mem.poison & (1u << i));
    if ((write_beats_seen >> i) & 1)
      l->mem.poison = (uint8_t)((l->mem.poison & ~(1u << i)) | (((write_poison >> i) & 1) << i) | kept);
  }
}

static void memory_write_drain(void) {
  while (mem_aw_head != mem_aw_tail && mem_w_head != mem_w_tail) {
    mem_aw_t *aw = &mem_aw_queue[mem_aw_head % MEM_QUEUE];
    mem_w_t *w = &mem_w_queue[mem_w_head % MEM_QUEUE];
    int beat = mem_w_beat, i;
    uint32_t line = aw->addr >> 6;
    if (beat == 0) {
      write_mask = 0;
      write_poison = 0;
      write_beats_seen = 0;
    }
    if (w->last != (beat == aw->len))
      ERR_LINE(-1, line, "memory WLAST %d on beat %d of a %d-beat write", w->last, beat, aw->len + 1);
    if (beat < BEATS) {
      for (i = 0; i < BEAT_BYTES; i++) {
        if (!(w->strb & (1 << i))) continue;
        write_byte[beat * BEAT_BYTES + i] = data_byte(w->word, i);
        write_mask |= 1ull << (beat * BEAT_BYTES + i);
      }
      if (w->strb) write_beats_seen |= (uint8_t)(1u << beat);
      write_poison |= (uint8_t)((w->user ? 1u : 0u) << beat);
    }
    mem_w_head++;
    if (w->last || beat >= aw->len) {
      memory_write_done(aw);
      trk[aw->htid].w_beats = BEATS;
      trk_retire_if_done(aw->htid);
      mem_aw_head++;
      mem_w_beat = 0;
    } else {
      mem_w_beat++;
    }
  }
}

int eh_ref_mem_aw(int id, uint32_t addr, int len, int size, int burst) {
  trk_t *t;
  int alone;
  uint32_t line = addr >> 6;
  begin_call();
  id &= num_trk - 1;
  trace("MEM AW id %d addr 0x%08x", id, addr);
  if ((addr & 63) || len != BEATS - 1 || size != 4 || burst != 1)
    ERR_LINE(-1, line, "memory write addr 0x%08x len %d size %d burst %d is not one whole line", addr, len, size,
             burst);
  if (trk[id].open && trk[id].aw) {
    if (!trk[id].b) ERR_LINE(-1, line, "memory write id %d issued while its last write is open", id);
    trk_reuse(id);
  }
  alone = !trk[id].open || (trk[id].line_known && trk[id].line != line);
  t = trk_for_output(id, 1, line, -1, 0);
  t->aw = 1;
  t->aw_alone = alone;
  if (mem_aw_tail - mem_aw_head >= MEM_QUEUE) {
    ERR(-1, "more than %d memory writes wait for data", MEM_QUEUE);
    return call_errors;
  }
  mem_aw_queue[mem_aw_tail % MEM_QUEUE].htid = id;
  mem_aw_queue[mem_aw_tail % MEM_QUEUE].addr = addr & ~63u;
  mem_aw_queue[mem_aw_tail % MEM_QUEUE].len = len;
  mem_aw_tail++;
  memory_write_drain();
  return call_errors;
}

int eh_ref_mem_w(const uint32_t *data, int strb, int last, int user) {
  mem_w_t *w;
  begin_call();
  trace("MEM W strb %04x last %d user %d data %08x", strb & 0xffff, last, user, data[0]);
  if (mem_w_tail - mem_w_head >= MEM_QUEUE) {
    ERR(-1, "more than %d memory write beats wait for an address", MEM_QUEUE);
    return call_errors;
  }
  w = &mem_w_queue[mem_w_tail % MEM_QUEUE];
  memcpy(w->word, data, sizeof w->word);
  w->strb = strb & 0xffff;
  w->last = last;
  w->user = user;
  mem_w_tail++;
  memory_write_drain();
  return call_errors;
}

int eh_ref_mem_b(int id, int resp) {
  trk_t *t;
  begin_call();
  id &= num_trk - 1;
  t = &trk[id];
  trace("MEM B id %d resp %d", id, resp);
  if (!t->open || !t->aw || t->b) {
    ERR(-1, "memory write response for id %d, which has no write open", id);
    return call_errors;
  }
  if (t->w_beats < BEATS) ERR_LINE(-1, t->line, "memory write response for id %d before its data", id);
  t->b = 1;
  trk_retire_if_done(id);
  return call_errors;
}

/* AXI BURSTS */
static uint32_t axi_beat_addr(const axi_burst_t *b, int beat) {
  uint32_t bytes = 1u << b->size;
  uint32_t aligned = b->addr & ~(bytes - 1);
  /* every beat of a FIXED burst keeps the start address, so an unaligned start keeps its lanes */
  if (b->burst == BURST_FIXED || beat == 0) return b->addr;
  if (b->burst == BURST_WRAP) {
    uint32_t total = bytes * (uint32_t)(b->len + 1);
    uint32_t lower = b->addr & ~(total - 1);
    return lower + ((aligned + (uint32_t)beat * bytes - lower) % total);
  }
  return aligned + (uint32_t)beat * bytes;
}

static uint32_t axi_lanes(const axi_burst_t *b, int beat) {
  uint32_t bytes = 1u << b->size;
  uint32_t addr = axi_beat_addr(b, beat);
  uint32_t first = addr & (BEAT_BYTES - 1);
  uint32_t last = ((addr & ~(bytes - 1)) + bytes - 1) & (BEAT_BYTES - 1);
  uint32_t lanes = 0, i;
  for (i = first; i <= last; i++) lanes |= 1u << i;
  return lanes;
}

/* I/O WRITES */
static void io_finish_entry(io_port_t *p) {
  io_write_t **tail = &io_pending;
  if (!p->building) return;
  while (*tail) tail = &(*tail)->next;
  *tail = p->building;
  p->building = NULL;
}

int eh_ref_io_aw(int port, int id, uint32_t addr, int len, int size, int burst) {
  io_port_t *p;
  axi_burst_t *b;
  begin_call();
  if (port < 0 || port >= num_io_ports) {
    ERR(-1, "write on I/O port %d, which does not exist", port);
    return call_errors;
  }
  p = &io_ports[port];
  trace("IO%d AW id %d addr 0x%08x len %d size %d burst %d", port, id, addr, len, size, burst);
  if (p->aw_tail - p->aw_head >= AXI_QUEUE) {
    ERR(-1, "I/O port %d has more than %d writes without data", port, AXI_QUEUE);
    return call_errors;
  }
  b = &p->aw[p->aw_tail % AXI_QUEUE];
  b->addr = addr;
  b->len = len;
  b->size = size > 4 ? 4 : size;
  b->burst = burst;
  b->id = id & (NUM_AXI_ID - 1);
  b->beat = 0;
  b->seq = p->seq++;
  b->illegal = eh_ref_axi_illegal(addr, len, size, burst);
  p->aw_tail++;
  p->aw_count[b->id]++;
  return call_errors;
}

int eh_ref_io_w(int port, const uint32_t *data, int strb, int last) {
  io_port_t *p;
  axi_burst_t *b;
  uint32_t addr, lanes, line;
  int i;
  begin_call();
  if (port < 0 || port >= num_io_ports) return call_errors;
  p = &io_ports[port];
  trace("IO%d W strb %04x last %d data %08x", port, strb & 0xffff, last, data[0]);
  if (p->aw_head == p->aw_tail) {
    ERR(-1, "I/O port %d accepted write data before its address, which the model does not follow", port);
    return call_errors;
  }
  b = &p->aw[p->aw_head % AXI_QUEUE];
  if (b->illegal) {
    b->beat++;
    if (b->beat > b->len) {
      p->b_illegal[b->id] |= 1u << p->b_owed[b->id];
      p->b_owed[b->id]++;
      p->aw_head++;
    }
    return call_errors;
  }
  addr = axi_beat_addr(b, b->beat);
  lanes = axi_lanes(b, b->beat) & (uint32_t)strb;
  line = addr >> 6;
  if (p->building && p->building->line != line) io_finish_entry(p);
  if (!p->building) {
    p->building = (io_write_t *)calloc(1, sizeof *p->building);
    if (!p->building) exit(2);
    p->building->port = port;
    p->building->id = b->id;
    p->building->line = line;
  }
  for (i = 0; i < BEAT_BYTES; i++) {
    int pos = (int)((addr & 0x30) + (uint32_t)i);
    if (!(lanes & (1u << i))) continue;
    p->building->byte[pos] = data_byte(data, i);
    p->building->mask |= 1ull << pos;
  }
  if (last != (b->beat == b->len))
    ERR(-1, "I/O port %d WLAST %d on beat %d of a %d-beat burst", port, last, b->beat, b->len + 1);
  b->beat++;
  if (last || b->beat > b->len) {
    io_finish_entry(p);
    p->b_owed[b->id]++;
    p->aw_head++;
  } else if ((axi_beat_addr(b, b->beat) >> 6) != line) {
    /* the port may ask for the line as soon as its own beats are in */
    io_finish_entry(p);
  }
  return call_errors;
}

int eh_ref_io_b(int port, int id, int resp) {
  io_port_t *p;
  begin_call();
  if (port < 0 || port >= num_io_ports) return call_errors;
  p = &io_ports[port];
  id &= NUM_AXI_ID - 1;
  trace("IO%d B id %d resp %d", port, id, resp);
  if (p->b_count[id] >= p->aw_count[id] || p->b_owed[id] == 0) {
    ERR(-1, "I/O port %d write response for id %d, which has no write burst whose data is in", port, id);
    return call_errors;
  }
  p->b_owed[id]--;
  p->b_count[id]++;
  if (resp != ((p->b_illegal[id] & 1) ? 2 : 0))
    ERR(-1, "I/O port %d write response %d for id %d, expected %s", port, resp, id,
        (p->b_illegal[id] & 1) ? "SLVERR" : "OKAY");
  p->b_illegal[id] >>= 1;
  return call_errors;
}

/* I/O READS */

/*
 * R beats carry no htid. Lines are served one transaction at a time, so the newest open transaction of the
 * line that no cluster request owns is the one reading it; it closes once the burst's beats of the line are out.
 */
static void io_read_served(int port, const axi_burst_t *b, uint32_t line) {
  int h, best = -1;
  trk_t *t;
  for (h = 0; h < MAX_TRK; h++) {
    t = &trk[h];
    if (!t->open || !t->line_known || t->line != line) continue;
    if (t->kind != TK_UNKNOWN && t->kind != TK_IO_READ) continue;
    if (t->kind == TK_IO_READ && t->io_r_beats >= t->io_r_expected) continue;
    if (best >= 0 && trk[best].kind == TK_IO_READ) continue;
    if (best < 0 || t->kind == TK_IO_READ || t->first_cycle >= trk[best].first_cycle) best = h;
  }
  if (best < 0) {
    ERR_LINE(-1, line, "I/O port %d read data for a line that no transaction read or snooped", port);
    return;
  }
  t = &trk[best];
  if (t->kind == TK_UNKNOWN) {
    int k;
    t->kind = TK_IO_READ;
    t->io_r_beats = 0;
    t->io_r_expected = 0;
    for (k = b->beat; k <= b->len && (axi_beat_addr(b, k) >> 6) == line; k++) t->io_r_expected++;
  }
  t->io_r_beats++;
  trk_retire_if_done(best);
}

int eh_ref_io_ar(int port, int id, uint32_t addr, int len, int size, int burst) {
  io_port_t *p;
  axi_burst_t *b;
  begin_call();
  if (port < 0 || port >= num_io_ports) {
    ERR(-1, "read on I/O port %d, which does not exist", port);
    return call_errors;
  }
  p = &io_ports[port];
  trace("IO%d AR id %d addr 0x%08x len %d size %d burst %d", port, id, addr, len, size, burst);
  if (p->ar_tail - p->ar_head >= AXI_QUEUE) {
    ERR(-1, "I/O port %d has more than %d reads open", port, AXI_QUEUE);
    return call_errors;
  }
  b = &p->ar[p->ar_tail % AXI_QUEUE];
  b->addr = addr;
  b->len = len;
  b->size = size > 4 ? 4 : size;
  b->burst = burst;
  b->id = id & (NUM_AXI_ID - 1);
  b->beat = 0;
  b->seq = p->seq++;
  b->illegal = eh_ref_axi_illegal(addr, len, size, burst);
  p->ar_tail++;
  return call_errors;
}

int eh_ref_io_r(int port, int id, const uint32_t *data, int resp, int last) {
  io_port_t *p;
  axi_burst_t *b = NULL;
  line_t *l;
  uint32_t addr, lanes;
  int k, beat, differs, poisoned;
  begin_call();
  if (port < 0 || port >= num_io_ports) return call_errors;
  p = &io_ports[port];
  id &= NUM_AXI_ID - 1;
  trace("IO%d R id %d resp %d last %d data %08x", port, id, resp, last, data[0]);
  for (k = p->ar_head; k != p->ar_tail; k++) {
    axi_burst_t *c = &p->ar[k % AXI_QUEUE];
    if (c->id == id && c->beat <= c->len) {
      b = c;
      break;
    }
  }
  if (!b) {
    ERR(-1, "I/O port %d read data for id %d, which has no read open", port, id);
    return call_errors;
  }
  if (b->illegal) {
    if (resp != 2 || data[0] || data[1] || data[2] || data[3])
      ERR(-1, "I/O port %d read id %d beat %d of a burst that breaks an AXI4 rule: response %d, data %08x", port,
          id, b->beat, resp, data[0] | data[1] | data[2] | data[3]);
    if (last != (b->beat == b->len))
      ERR(-1, "I/O port %d RLAST %d on beat %d of a %d-beat burst", port, last, b->beat, b->len + 1);
    b->beat++;
    while (p->ar_head != p->ar_tail && p->ar[p->ar_head % AXI_QUEUE].beat > p->ar[p->ar_head % AXI_QUEUE].len)
      p->ar_head++;
    return call_errors;
  }
  addr = axi_beat_addr(b, b->beat);
  lanes = axi_lanes(b, b->beat);
  l = line_get(addr >> 6);
  beat = (int)((addr >> 4) & 3);
  if (last != (b->beat == b->len))
    ERR_LINE(-1, l->line, "I/O port %d RLAST %d on beat %d of a %d-beat burst", port, last, b->beat, b->len + 1);
  inv_due_check(l, "I/O read data");
  if (l->owner >= 0) evict_settle(l, l->owner, -1);
  if (!value_known(l)) {
    ERR_LINE(l->owner, l->line, "I/O port %d read data while the latest data is still at an owner", port);
  } else if (((l->lost | l->poison_any) >> beat) & 1) {
    poisoned = poison_expected(l, beat, (l->lost >> beat) & 1, resp == 2);
    if (resp != (poisoned ? 2 : 0))
      ERR_LINE(-1, l->line, "I/O port %d read response %d for a beat of a line lost with a fenced cluster", port,
               resp);
  } else {
    differs = beat_differs(&l->val, beat, data, lanes);
    if (differs >= 0)
      ERR_LINE(-1, l->line, "I/O port %d read id %d beat %d byte %d is 0x%02x, expected 0x%02x", port, id, b->beat,
               beat * BEAT_BYTES + differs, data_byte(data, differs), l->val.byte[beat * BEAT_BYTES + differs]);
    poisoned = (l->val.poison >> beat) & 1;
    if (resp != (poisoned ? 2 : 0))
      ERR_LINE(-1, l->line, "I/O port %d read response %d for a beat whose poison is %d", port, resp, poisoned);
  }
  io_read_served(port, b, l->line);
  b->beat++;
  while (p->ar_head != p->ar_tail && p->ar[p->ar_head % AXI_QUEUE].beat > p->ar[p->ar_head % AXI_QUEUE].len)
    p->ar_head++;
  return call_errors;
}

/* GOLDEN MEMORY QUERIES */
int eh_ref_evict_hang(uint32_t line) {
  const line_t *l = line_lookup(line & 0x3ffffffu, 0);
  return l && l->evict_hang;
}

void eh_ref_evict_hang_settle(uint32_t line) {
  line_t *l = line_lookup(line & 0x3ffffffu, 0);
  if (l) l->evict_hang = 0;
}

int eh_ref_owner_return(uint32_t line) {
  const line_t *l = line_lookup(line & 0x3ffffffu, 0);
  return l && l->owner_return_cycle ? l->owner_return_cycle : -1;
}

/* END OF TEST */
int eh_ref_end(void) {
  int h, c, x, p, id;
  io_write_t *w;
  begin_call();
  for (h = 0; h < MAX_TRK; h++) {
    trk_t *t = &trk[h];
    if (!t->open) continue;
    if (trk_done(t))
      trk_close(h, "closed");
    else
      trk_close(h, "left open at the end of the test");
  }
  for (x = 0; x < MAX_PARKED; x++)
    if (parked_htid[x] >= 0)
      ERR_LINE(parked[x].req_cluster, parked[x].line, "AtomicData of htid %d txn %d never reached cluster %d",
               parked_htid[x], parked[x].req_txn, parked[x].req_cluster);
  for (x = 0; x < (int)line_capacity; x++)
    if (line_table[x].used) inv_due_check(&line_table[x], "end of test");
  for (c = 0; c < num_clusters; c++) {
    if (is_hung(c)) continue;
    for (x = 0; x < NUM_TXN; x++) {
      request_t *r = &requests[c][x];
      if (r->valid)
        ERR_LINE(c, r->addr >> 6, "%s txn %d never completed", req_name[r->opcode], x);
    }
    for (x = 0; x < num_slices; x++)
      if (credits_owed[c][x])
        ERR(c, "%d retried requests of slice %d never got a PCrdGrant", credits_owed[c][x], x);
    if (dn_msg_htid[c] >= 0) ERR(c, "CompData of htid %d cut short", dn_msg_htid[c]);
  }
  if (mem_aw_head != mem_aw_tail) ERR(-1, "%d memory writes never got their data", mem_aw_tail - mem_aw_head);
  if (mem_w_head != mem_w_tail) ERR(-1, "%d memory write beats without an address", mem_w_tail - mem_w_head);
  for (w = io_pending; w; w = w->next)
    ERR_LINE(-1, w->line, "I/O port %d id %d write never reached memory", w->port, w->id);
  for (p = 0; p < num_io_ports; p++) {
    if (io_ports[p].building) ERR_LINE(-1, io_ports[p].building->line, "I/O port %d write burst cut short", p);
    if (io_ports[p].aw_head != io_ports[p].aw_tail) ERR(-1, "I/O port %d write burst without all its data", p);
    if (io_ports[p].ar_head != io_ports[p].ar_tail) ERR(-1, "I/O port %d read burst without all its data", p);
    for (id = 0; id < NUM_AXI_ID; id++)
      if (io_ports[p].b_owed[id]) ERR(-1, "I/O port %d id %d write never answered", p, id);
  }
  return error_total;
}
