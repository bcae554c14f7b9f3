#include "eh_ref.h"

#include <stdio.h>
#include <string.h>

/* OPCODES AS ON THE LINKS */
enum { RS, RU, CU, WB, EV, AT };
enum { S_INV, S_UNIQUE, S_SHARED, S_FWD_SHARED, S_FWD_UNIQUE };
enum { U_SNP_RESP, U_COMP_ACK, U_INV_ACK };
enum { D_COMP, D_DBID, D_RETRY, D_PCRD, D_INV_ACK };
enum { UD_SNP_DATA, UD_WRITE, UD_ATOMIC, UD_FWD };
enum { DD_COMP_DATA, DD_ATOMIC };
enum { I, SC, UC, UDIRTY };

static int cycle;
static int passed, failed;

static void tick(void) { eh_ref_cycle(++cycle); }

/* line contents are a seed per line, so every value written is distinct */
static void pattern(unsigned seed, int beat, uint32_t *w) {
  int i;
  for (i = 0; i < 4; i++) w[i] = seed * 0x9e3779b9u + (unsigned)beat * 0x01000193u + (unsigned)i * 0x10001u;
}

/* MESSAGE SEQUENCES */
static void mem_read(int htid, uint32_t addr, unsigned seed, int poison_beat) {
  uint32_t w[4];
  int b;
  eh_ref_mem_ar(htid, addr, 3, 4, 1);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(seed, b, w);
    eh_ref_mem_r(htid, w, 0, b == 3, b == poison_beat);
    tick();
  }
}

static void mem_write(int htid, uint32_t addr, unsigned seed, int poison_beat) {
  uint32_t w[4];
  int b;
  eh_ref_mem_aw(htid, addr, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    pattern(seed, b, w);
    eh_ref_mem_w(w, 0xffff, b == 3, b == poison_beat);
    tick();
  }
  eh_ref_mem_b(htid, 0);
  tick();
}

static void comp_data(int cluster, int txn, int htid, int state, int ack, unsigned seed, int poison_beat) {
  uint32_t w[4];
  int b;
  for (b = 0; b < 4; b++) {
    pattern(seed, b, w);
    eh_ref_dat_dn(cluster, DD_COMP_DATA, txn, htid, b, state, ack, 0, b == poison_beat, w);
    tick();
  }
}

/* The first beats of an upstream data message, a cycle each */
static void data_up_beats(int cluster, int opcode, int htid, int state, int dirty, int shared, int valid,
                          unsigned seed, int beats) {
  uint32_t w[4];
  int b;
  for (b = 0; b < beats; b++) {
    pattern(seed, b, w);
    eh_ref_dat_up(cluster, opcode, htid, b, state, dirty, shared, valid, 0, w);
    tick();
  }
}

static void data_up(int cluster, int opcode, int htid, int state, int dirty, int shared, int valid, unsigned seed) {
  data_up_beats(cluster, opcode, htid, state, dirty, shared, valid, seed, 4);
}

/* ReadShared of a line nobody holds */
static void read_shared_miss(int cluster, int txn, int htid, uint32_t addr, unsigned seed) {
  eh_ref_req(cluster, RS, txn, addr, 1, 0, 0);
  tick();
  mem_read(htid, addr, seed, -1);
  comp_data(cluster, txn, htid, SC, 0, seed, -1);
  eh_ref_rsp_up(cluster, U_COMP_ACK, htid, 0, 0, 0, 0);
  tick();
}

/* ReadUnique of a line shared by the clusters in mask */
static void read_unique_shared(int cluster, int txn, int htid, uint32_t addr, unsigned mask, unsigned seed,
                               int ack_count) {
  int c, n = 0;
  eh_ref_req(cluster, RU, txn, addr, 1, 0, 0);
  tick();
  for (c = 0; c < 8; c++)
    if (mask & (1u << c)) eh_ref_snp(c, S_INV, htid, addr >> 6, cluster, txn);
  tick();
  mem_read(htid, addr, seed, -1);
  for (c = 0; c < 8; c++) {
    if (!(mask & (1u << c))) continue;
    eh_ref_rsp_up(c, U_INV_ACK, htid, 1, 0, 0, 0);
    tick();
    eh_ref_rsp_dn(cluster, D_INV_ACK, txn, htid, 0, 0);
    tick();
    n++;
  }
  comp_data(cluster, txn, htid, UC, ack_count < 0 ? n : ack_count, seed, -1);
  eh_ref_rsp_up(cluster, U_COMP_ACK, htid, 0, 0, 0, 0);
  tick();
}

/* ReadShared of a line owned dirty by owner, data forwarded */
static void read_shared_forward(int cluster, int txn, int htid, uint32_t addr, int owner, unsigned dirty_seed) {
  eh_ref_req(cluster, RS, txn, addr, 1, 0, 0);
  tick();
  eh_ref_snp(owner, S_FWD_SHARED, htid, addr >> 6, cluster, txn);
  tick();
  data_up(owner, UD_FWD, htid, SC, 0, 0, 0, dirty_seed);
  eh_ref_rsp_up(owner, U_SNP_RESP, htid, 1, 1, 1, 1);
  tick();
  comp_data(cluster, txn, htid, SC, 0, dirty_seed, -1);
  mem_write(htid, addr, dirty_seed, -1);
  eh_ref_rsp_up(cluster, U_COMP_ACK, htid, 0, 0, 0, 0);
  tick();
}

static void write_back(int cluster, int txn, int htid, uint32_t addr, unsigned seed) {
  eh_ref_req(cluster, WB, txn, addr, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(cluster, D_DBID, txn, htid, 0, 0);
  tick();
  data_up(cluster, UD_WRITE, htid, 0, 0, 0, 1, seed);
  mem_write(htid, addr, seed, -1);
}

/* I/O bursts of one line */
static void io_write_data(int port, int id, uint32_t addr, unsigned seed) {
  uint32_t w[4];
  int b;
  eh_ref_io_aw(port, id, addr, 3, 4, 1);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(seed, b, w);
    eh_ref_io_w(port, w, 0xffff, b == 3);
    tick();
  }
}

static void io_read_data(int port, int id, uint32_t addr, unsigned seed) {
  uint32_t w[4];
  int b;
  for (b = 0; b < 4; b++) {
    pattern(seed, b, w);
    eh_ref_io_r(port, id, w, 0, b == 3);
    tick();
  }
  (void)addr;
}

/* ReadUnique of a line nobody holds, leaving the requester owner */
static void read_unique_miss(int cluster, int txn, int htid, uint32_t addr, unsigned seed) {
  eh_ref_req(cluster, RU, txn, addr, 1, 0, 0);
  tick();
  mem_read(htid, addr, seed, -1);
  comp_data(cluster, txn, htid, UC, 0, seed, -1);
  eh_ref_rsp_up(cluster, U_COMP_ACK, htid, 0, 0, 0, 0);
  tick();
}

/* I/O read of a line owned dirty by owner, which keeps a clean copy */
static void io_read_owned(int port, int id, int htid, uint32_t addr, int owner, unsigned dirty_seed) {
  eh_ref_io_ar(port, id, addr, 3, 4, 1);
  tick();
  eh_ref_snp(owner, S_SHARED, htid, addr >> 6, 8 + port, id);
  tick();
  data_up(owner, UD_SNP_DATA, htid, 0, 1, 1, 0, dirty_seed);
  mem_write(htid, addr, dirty_seed, -1);
  io_read_data(port, id, addr, dirty_seed);
}

/* data sequences with a poison mask, for lines lost with a fenced cluster */
static void comp_data_mask(int cluster, int txn, int htid, int state, int ack, unsigned seed, unsigned poison) {
  uint32_t w[4];
  int b;
  for (b = 0; b < 4; b++) {
    pattern(seed, b, w);
    eh_ref_dat_dn(cluster, DD_COMP_DATA, txn, htid, b, state, ack, 0, (poison >> b) & 1, w);
    tick();
  }
}

static void mem_write_mask(int htid, uint32_t addr, unsigned seed, unsigned poison) {
  uint32_t w[4];
  int b;
  eh_ref_mem_aw(htid, addr, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    pattern(seed, b, w);
    eh_ref_mem_w(w, 0xffff, b == 3, (poison >> b) & 1);
    tick();
  }
  eh_ref_mem_b(htid, 0);
  tick();
}

static void mem_read_mask(int htid, uint32_t addr, unsigned seed, unsigned poison) {
  uint32_t w[4];
  int b;
  eh_ref_mem_ar(htid, addr, 3, 4, 1);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(seed, b, w);
    eh_ref_mem_r(htid, w, 0, b == 3, (poison >> b) & 1);
    tick();
  }
}

/* SnpUnique to every cluster in mask, each answering without data and held as given */
static void broadcast(int htid, uint32_t addr, unsigned mask, unsigned held) {
  int c;
  for (c = 0; c < 8; c++)
    if ((mask >> c) & 1) eh_ref_snp(c, S_UNIQUE, htid, addr >> 6, 0, 0);
  tick();
  for (c = 0; c < 8; c++)
    if ((mask >> c) & 1) eh_ref_rsp_up(c, U_SNP_RESP, htid, (held >> c) & 1, 0, 0, 0);
  tick();
}

static void hang(int cluster) {
  eh_ref_hang(cluster);
  tick();
  tick();
  tick();
}

/* RESULTS */
static void expect(const char *name, int want_errors) {
  int errors = eh_ref_end();
  int ok = want_errors ? errors > 0 : errors == 0;
  while (eh_ref_pending_errors()) {
    const char *text = eh_ref_next_error();
    if (!ok || want_errors) printf("  %s: %s\n", name, text);
  }
  printf("%s %s (%d model errors)\n", ok ? "PASS" : "FAIL", name, errors);
  if (ok)
    passed++;
  else
    failed++;
}

static void start(int clusters, int io_ports) {
  eh_ref_init(clusters, io_ports);
  cycle = 0;
  tick();
}

/* LEGAL SEQUENCES */
static void legal_read_shared(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x1000, 11);
  read_shared_miss(1, 4, 7, 0x1000, 11);
  expect("legal ReadShared miss and hit", 0);
}

static void legal_read_unique_sharers(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x2000, 21);
  read_shared_miss(1, 1, 4, 0x2000, 21);
  read_unique_shared(2, 5, 9, 0x2000, 0x3, 21, -1);
  expect("legal ReadUnique with two sharers invalidated", 0);
}

static void legal_invacks_after_data(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x2400, 22);
  eh_ref_req(2, RU, 5, 0x2400, 1, 0, 0);
  tick();
  eh_ref_snp(0, S_INV, 9, 0x2400 >> 6, 2, 5);
  tick();
  mem_read(9, 0x2400, 22, -1);
  comp_data(2, 5, 9, UC, 1, 22, -1);
  eh_ref_rsp_up(0, U_INV_ACK, 9, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(2, D_INV_ACK, 5, 9, 0, 0);
  tick();
  eh_ref_rsp_up(2, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  expect("legal InvAck relayed after CompData", 0);
}

static void legal_forward_and_writeback(void) {
  start(8, 2);
  read_unique_shared(2, 5, 9, 0x3000, 0, 31, 0);
  read_shared_forward(3, 6, 12, 0x3000, 2, 32);
  /* both are sharers now; a ReadUnique from a third cluster invalidates both */
  read_unique_shared(4, 1, 13, 0x3000, 0xc, 32, -1);
  write_back(4, 2, 14, 0x3000, 33);
  read_shared_miss(0, 1, 15, 0x3000, 33);
  expect("legal forward, invalidation and WriteBack", 0);
}

static void legal_forward_unique_resp_first(void) {
  start(8, 2);
  read_unique_shared(2, 5, 9, 0x3400, 0, 34, 0);
  eh_ref_req(5, RU, 3, 0x3400, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_UNIQUE, 20, 0x3400 >> 6, 5, 3);
  tick();
  eh_ref_rsp_up(2, U_SNP_RESP, 20, 1, 1, 1, 0);
  tick();
  data_up(2, UD_FWD, 20, UDIRTY, 0, 0, 0, 35);
  comp_data(5, 3, 20, UDIRTY, 0, 35, -1);
  eh_ref_rsp_up(5, U_COMP_ACK, 20, 0, 0, 0, 0);
  tick();
  write_back(5, 4, 21, 0x3400, 36);
  expect("legal SnpFwdUnique with SnpResp before FwdData", 0);
}

static void legal_clean_unique(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x4000, 41);
  read_shared_miss(1, 1, 4, 0x4000, 41);
  eh_ref_req(1, CU, 2, 0x4000, 1, 0, 0);
  tick();
  eh_ref_snp(0, S_INV, 6, 0x4000 >> 6, 1, 2);
  eh_ref_rsp_dn(1, D_COMP, 2, 6, 1, UC);
  tick();
  eh_ref_rsp_up(0, U_INV_ACK, 6, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_INV_ACK, 2, 6, 0, 0);
  tick();
  eh_ref_rsp_up(1, U_COMP_ACK, 6, 0, 0, 0, 0);
  tick();
  /* clean owner leaves by Evict, memory stays current */
  eh_ref_req(1, EV, 3, 0x4000, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_COMP, 3, 8, 0, I);
  tick();
  read_shared_miss(2, 1, 9, 0x4000, 41);
  expect("legal CleanUnique, Evict and reread", 0);
}

static void legal_retry(void) {
  start(8, 2);
  eh_ref_req(3, RS, 7, 0x5000, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_RETRY, 7, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_PCRD, 0, 0, 0, 0);
  tick();
  eh_ref_req(3, RS, 7, 0x5000, 0, 0, 0);
  tick();
  mem_read(2, 0x5000, 51, -1);
  comp_data(3, 7, 2, SC, 0, 51, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 2, 0, 0, 0, 0);
  tick();
  expect("legal retry, credit grant and resend", 0);
}

static void legal_poison(void) {
  start(8, 2);
  eh_ref_req(0, RS, 1, 0x6000, 1, 0, 0);
  tick();
  mem_read(3, 0x6000, 61, 2);
  comp_data(0, 1, 3, SC, 0, 61, 2);
  eh_ref_rsp_up(0, U_COMP_ACK, 3, 0, 0, 0, 0);
  tick();
  expect("legal poisoned memory beat carried to the requester", 0);
}

static void legal_atomic(void) {
  uint32_t operand[4] = {5, 0, 0, 0};
  uint32_t old[4] = {0, 0, 0, 0};
  uint32_t w[4];
  start(8, 2);
  read_shared_miss(1, 1, 3, 0x7000, 71);
  eh_ref_req(0, AT, 2, 0x7010, 1, 0, 1);
  tick();
  eh_ref_snp(1, S_INV, 5, 0x7000 >> 6, 0, 2);
  tick();
  mem_read(5, 0x7000, 71, -1);
  eh_ref_rsp_up(1, U_INV_ACK, 5, 1, 0, 0, 0);
  eh_ref_rsp_dn(0, D_DBID, 2, 5, 0, 0);
  tick();
  eh_ref_dat_up(0, UD_ATOMIC, 5, 0, 0, 0, 0, 0, 0, operand);
  tick();
  pattern(71, 1, w);
  old[0] = w[0];
  old[1] = w[1];
  eh_ref_dat_dn(0, DD_ATOMIC, 2, 5, 0, 0, 0, 0, 0, old);
  tick();
  {
    uint64_t sum = (((uint64_t)w[1] << 32) | w[0]) + 5;
    int b;
    eh_ref_mem_aw(5, 0x7000, 3, 4, 1);
    for (b = 0; b < 4; b++) {
      pattern(71, b, w);
      if (b == 1) {
        w[0] = (uint32_t)sum;
        w[1] = (uint32_t)(sum >> 32);
      }
      eh_ref_mem_w(w, 0xffff, b == 3, 0);
      tick();
    }
    eh_ref_mem_b(5, 0);
    tick();
  }
  expect("legal 64-bit atomic add on a shared line", 0);
}

static void legal_io(void) {
  uint32_t w[4];
  int b;
  start(8, 2);
  /* full-line write from port 1, then a 4-beat read from port 0 */
  eh_ref_io_aw(1, 3, 0x8000, 3, 4, 1);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(81, b, w);
    eh_ref_io_w(1, w, 0xffff, b == 3);
    tick();
  }
  mem_write(17, 0x8000, 81, -1);
  eh_ref_io_b(1, 3, 0);
  tick();
  eh_ref_io_ar(0, 2, 0x8000, 3, 4, 1);
  tick();
  mem_read(18, 0x8000, 81, -1);
  for (b = 0; b < 4; b++) {
    pattern(81, b, w);
    eh_ref_io_r(0, 2, w, 0, b == 3);
    tick();
  }
  expect("legal I/O full-line write and read back", 0);
}

static void legal_clean_unique_comp_first(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x4400, 42);
  read_shared_miss(1, 1, 4, 0x4400, 42);
  read_shared_miss(2, 1, 5, 0x4400, 42);
  eh_ref_req(1, CU, 2, 0x4400, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_COMP, 2, 6, 2, UC);
  tick();
  eh_ref_snp(0, S_INV, 6, 0x4400 >> 6, 1, 2);
  tick();
  eh_ref_snp(2, S_INV, 6, 0x4400 >> 6, 1, 2);
  tick();
  eh_ref_rsp_up(2, U_INV_ACK, 6, 1, 0, 0, 0);
  eh_ref_rsp_up(0, U_INV_ACK, 6, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_INV_ACK, 2, 6, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_INV_ACK, 2, 6, 0, 0);
  tick();
  eh_ref_rsp_up(1, U_COMP_ACK, 6, 0, 0, 0, 0);
  tick();
  expect("legal CleanUnique Comp sent before its SnpInvs", 0);
}

static void legal_clean_unique_answers_before_comp(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x4800, 43);
  read_shared_miss(1, 0, 4, 0x4800, 43);
  eh_ref_req(1, CU, 0, 0x4800, 1, 0, 0);
  tick();
  eh_ref_snp(0, S_INV, 6, 0x4800 >> 6, 1, 0);
  tick();
  eh_ref_rsp_up(0, U_INV_ACK, 6, 1, 0, 0, 0);
  eh_ref_rsp_dn(1, D_COMP, 0, 6, 1, UC);
  tick();
  eh_ref_rsp_dn(1, D_INV_ACK, 0, 6, 0, 0);
  tick();
  eh_ref_rsp_up(1, U_COMP_ACK, 6, 0, 0, 0, 0);
  tick();
  expect("legal CleanUnique whose InvAck arrives in the cycle of the Comp", 0);
}

static void legal_io_read_owned_then_read_unique(void) {
  start(8, 2);
  read_unique_miss(1, 0, 0, 0x9000, 90);
  io_read_owned(1, 11, 0, 0x9000, 1, 91);
  /* the old owner keeps SC, so the next ReadUnique invalidates it on the same htid */
  eh_ref_req(2, RU, 0, 0x9000, 1, 0, 0);
  tick();
  eh_ref_mem_ar(0, 0x9000, 3, 4, 1);
  tick();
  eh_ref_snp(1, S_INV, 0, 0x9000 >> 6, 2, 0);
  tick();
  eh_ref_rsp_up(1, U_INV_ACK, 0, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(2, D_INV_ACK, 0, 0, 0, 0);
  tick();
  {
    uint32_t w[4];
    int b;
    for (b = 0; b < 4; b++) {
      pattern(91, b, w);
      eh_ref_mem_r(0, w, 0, b == 3, 0);
      tick();
    }
  }
  comp_data(2, 0, 0, UC, 1, 91, -1);
  eh_ref_rsp_up(2, U_COMP_ACK, 0, 0, 0, 0, 0);
  tick();
  expect("legal I/O read of an owned line, then ReadUnique invalidates the old owner", 0);
}

static void legal_io_write_owned(void) {
  start(8, 2);
  read_unique_miss(3, 0, 2, 0xa000, 100);
  io_write_data(0, 5, 0xa000, 101);
  eh_ref_snp(3, S_INV, 16, 0xa000 >> 6, 8, 5);
  tick();
  eh_ref_rsp_up(3, U_INV_ACK, 16, 1, 0, 0, 0);
  tick();
  mem_write(16, 0xa000, 101, -1);
  eh_ref_io_b(0, 5, 0);
  tick();
  read_shared_miss(4, 0, 16, 0xa000, 101);
  expect("legal full-line I/O write invalidates the owner with SnpInv", 0);
}

static void legal_io_write_before_snoop(void) {
  start(8, 2);
  read_shared_miss(0, 0, 2, 0xa400, 102);
  read_shared_miss(2, 0, 3, 0xa400, 102);
  io_write_data(1, 7, 0xa400, 103);
  eh_ref_snp(2, S_INV, 10, 0xa400 >> 6, 9, 7);
  tick();
  /* cluster 0 waits for a snoop credit while the write goes to memory */
  mem_write(10, 0xa400, 103, -1);
  eh_ref_snp(0, S_INV, 10, 0xa400 >> 6, 9, 7);
  tick();
  eh_ref_rsp_up(2, U_INV_ACK, 10, 1, 0, 0, 0);
  eh_ref_rsp_up(0, U_INV_ACK, 10, 1, 0, 0, 0);
  tick();
  eh_ref_io_b(1, 7, 0);
  tick();
  read_shared_miss(1, 0, 11, 0xa400, 103);
  expect("legal I/O write reaches memory before a credit-stalled SnpInv", 0);
}

static void legal_io_write_after_evict_lookup(void) {
  start(8, 2);
  read_shared_miss(0, 0, 2, 0xa800, 104);
  read_shared_miss(3, 0, 3, 0xa800, 104);
  eh_ref_req(3, EV, 1, 0xa800, 1, 0, 0);
  tick();
  io_write_data(1, 7, 0xa800, 105);
  /* the Evict was looked up first, so only cluster 0 is snooped, and its Comp leaves after the write */
  eh_ref_snp(0, S_INV, 10, 0xa800 >> 6, 9, 7);
  tick();
  eh_ref_rsp_up(0, U_INV_ACK, 10, 1, 0, 0, 0);
  tick();
  mem_write(10, 0xa800, 105, -1);
  eh_ref_rsp_dn(3, D_COMP, 1, 4, 0, I);
  tick();
  eh_ref_io_b(1, 7, 0);
  tick();
  read_shared_miss(1, 0, 11, 0xa800, 105);
  expect("legal I/O write to memory while an Evict looked up ahead of it waits for its Comp", 0);
}

/* unaligned FIXED burst of 8-byte beats at 0x19 of a line owned clean, masked memory write of lanes 9-15 */
static void io_fixed_to_clean_owner(uint32_t addr, int strobe_lane_8) {
  uint32_t w[4], last[4], zero[4] = {0, 0, 0, 0};
  int b;
  read_unique_miss(3, 0, 2, addr, 120);
  eh_ref_io_aw(0, 4, addr + 0x19, 3, 3, 0);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(121, b, w);
    eh_ref_io_w(0, w, 0xffff, b == 3);
    tick();
  }
  eh_ref_snp(3, S_UNIQUE, 12, addr >> 6, 8, 4);
  tick();
  eh_ref_rsp_up(3, U_SNP_RESP, 12, 1, 0, 0, 0);
  tick();

  /* the last beat wins every lane */
  pattern(121, 3, last);
  eh_ref_mem_aw(12, addr, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    eh_ref_mem_w(b == 1 ? last : zero, b == 1 ? (strobe_lane_8 ? 0xff00 : 0xfe00) : 0, b == 3, 0);
    tick();
  }
  eh_ref_mem_b(12, 0);
  tick();
  eh_ref_io_b(0, 4, 0);
  tick();
}

static void legal_io_fixed_unaligned_clean_owner(void) {
  start(8, 2);
  io_fixed_to_clean_owner(0xc000, 0);
  expect("legal unaligned FIXED I/O write to a clean owner keeps its lanes on every beat", 0);
}

static void bad_io_fixed_lane_below_start(void) {
  start(8, 2);
  io_fixed_to_clean_owner(0xc400, 1);
  expect("error: unaligned FIXED I/O write reaches memory on a lane below its start", 1);
}

/*
 * One beat written into beat 1 of a line owned clean by cluster 3. The SnpUnique goes out on snoop_htid and the
 * masked write on write_htid. With busy_set, a read of another line of the set runs after the owner's grant, so
 * the SnpUnique may be a victim's.
 */
static void io_partial_to_clean_owner(uint32_t addr, int snoop_htid, int write_htid, int busy_set) {
  uint32_t w[4], zero[4] = {0, 0, 0, 0};
  int b;
  read_unique_miss(3, 0, 2, addr, 150);
  pattern(151, 0, w);
  eh_ref_io_aw(0, 6, addr + 0x10, 0, 4, 1);
  tick();
  eh_ref_io_w(0, w, 0xffff, 1);
  tick();
  if (busy_set) read_shared_miss(5, 0, 4, addr + 0x40000, 152);
  eh_ref_snp(3, S_UNIQUE, snoop_htid, addr >> 6, 0, 0);
  tick();
  eh_ref_rsp_up(3, U_SNP_RESP, snoop_htid, 1, 0, 0, 0);
  tick();
  eh_ref_mem_aw(write_htid, addr, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    eh_ref_mem_w(b == 1 ? w : zero, b == 1 ? 0xffff : 0, b == 3, 0);
    tick();
  }
  eh_ref_mem_b(write_htid, 0);
  tick();
  eh_ref_io_b(0, 6, 0);
  tick();
}

static void legal_io_partial_clean_owner_same_tracker(void) {
  start(8, 2);
  io_partial_to_clean_owner(0xf000, 12, 12, 0);
  expect("legal partial I/O write to a clean owner, written on the tracker of its SnpUnique", 0);
}

static void bad_io_partial_clean_owner_other_tracker(void) {
  start(8, 2);
  io_partial_to_clean_owner(0xf400, 12, 13, 0);
  expect("error: partial I/O write written on another tracker than its SnpUnique", 1);
}

static void legal_io_partial_after_victim(void) {
  start(8, 2);
  io_partial_to_clean_owner(0xf800, 29, 13, 1);
  expect("legal victim SnpUnique in a busy set, then the partial I/O write on its own tracker", 0);
}

/*
 * A two-line INCR write of whole lines. The first line reaches memory before the second line's data, after
 * first_beats of its own beats.
 */
static void io_two_lines_early(uint32_t addr, int first_beats) {
  uint32_t w[4];
  int b;
  eh_ref_io_aw(1, 2, addr, 7, 4, 1);
  tick();
  for (b = 0; b < first_beats; b++) {
    pattern(160, b, w);
    eh_ref_io_w(1, w, 0xffff, 0);
    tick();
  }
  mem_write(14, addr, 160, -1);
  for (b = first_beats; b < 4; b++) {
    pattern(160, b, w);
    eh_ref_io_w(1, w, 0xffff, 0);
    tick();
  }
  for (b = 0; b < 4; b++) {
    pattern(161, b, w);
    eh_ref_io_w(1, w, 0xffff, b == 3);
    tick();
  }
  mem_write(15, addr + 64, 161, -1);
  eh_ref_io_b(1, 2, 0);
  tick();
}

static void legal_io_line_written_before_next_line(void) {
  start(8, 2);
  io_two_lines_early(0xfc00, 4);
  expect("legal first line of an I/O write burst written before the next line's data", 0);
}

static void bad_io_line_written_before_its_data(void) {
  start(8, 2);
  io_two_lines_early(0x10c00, 3);
  expect("error: line of an I/O write burst written before its last beat", 1);
}

/* 8-byte I/O write into lanes 8-15 of beat 1 of a line memory holds with beat 1 poisoned, then a read */
static void io_partial_over_poison(uint32_t addr, int wuser, int read_poison) {
  uint32_t w[4], old[4], merged[4], zero[4] = {0, 0, 0, 0};
  int b;
  eh_ref_req(0, RS, 0, addr, 1, 0, 0);
  tick();
  mem_read(2, addr, 130, 1);
  comp_data(0, 0, 2, SC, 0, 130, 1);
  eh_ref_rsp_up(0, U_COMP_ACK, 2, 0, 0, 0, 0);
  tick();

  pattern(131, 0, w);
  eh_ref_io_aw(0, 3, addr + 0x18, 0, 3, 1);
  tick();
  eh_ref_io_w(0, w, 0xff00, 1);
  tick();
  eh_ref_snp(0, S_INV, 12, addr >> 6, 8, 3);
  tick();
  eh_ref_rsp_up(0, U_INV_ACK, 12, 1, 0, 0, 0);
  tick();
  eh_ref_mem_aw(12, addr, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    eh_ref_mem_w(b == 1 ? w : zero, b == 1 ? 0xff00 : 0, b == 3, b == 1 && wuser);
    tick();
  }
  eh_ref_mem_b(12, 0);
  tick();
  eh_ref_io_b(0, 3, 0);
  tick();

  /* the written lanes are new, the rest of the beat and its poison are kept */
  eh_ref_req(4, RS, 0, addr, 1, 0, 0);
  tick();
  eh_ref_mem_ar(5, addr, 3, 4, 1);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(130, b, old);
    memcpy(merged, old, sizeof merged);
    if (b == 1) {
      merged[2] = w[2];
      merged[3] = w[3];
    }
    eh_ref_mem_r(5, merged, 0, b == 3, b == 1);
    tick();
  }
  for (b = 0; b < 4; b++) {
    pattern(130, b, old);
    memcpy(merged, old, sizeof merged);
    if (b == 1) {
      merged[2] = w[2];
      merged[3] = w[3];
    }
    eh_ref_dat_dn(4, DD_COMP_DATA, 0, 5, b, SC, 0, 0, b == 1 && read_poison, merged);
    tick();
  }
  eh_ref_rsp_up(4, U_COMP_ACK, 5, 0, 0, 0, 0);
  tick();
}

static void legal_io_partial_keeps_poison(void) {
  start(8, 2);
  io_partial_over_poison(0xd000, 0, 1);
  expect("legal masked write of I/O data over a poisoned beat, which stays poisoned", 0);
}

static void bad_io_partial_poisons_written_bytes(void) {
  start(8, 2);
  io_partial_over_poison(0xd400, 1, 1);
  expect("error: masked write of I/O data with WUSER 1 on a line that is not lost", 1);
}

static void bad_io_partial_clears_poison(void) {
  start(8, 2);
  io_partial_over_poison(0xd800, 0, 0);
  expect("error: beat delivered clean after a masked write left poisoned bytes in it", 1);
}

static void legal_victim_names_cluster_zero(void) {
  start(8, 2);
  read_shared_miss(4, 0, 1, 0xb000, 110);
  read_shared_miss(7, 0, 2, 0xb000, 110);
  /* cluster 0 txn 0 waits for the line while a victim of it carries req 0/0 */
  eh_ref_req(0, RS, 0, 0xb000, 1, 0, 0);
  tick();
  eh_ref_snp(4, S_INV, 29, 0xb000 >> 6, 0, 0);
  eh_ref_snp(7, S_INV, 29, 0xb000 >> 6, 0, 0);
  tick();
  eh_ref_rsp_up(4, U_INV_ACK, 29, 1, 0, 0, 0);
  eh_ref_rsp_up(7, U_INV_ACK, 29, 1, 0, 0, 0);
  tick();
  mem_read(5, 0xb000, 110, -1);
  comp_data(0, 0, 5, SC, 0, 110, -1);
  eh_ref_rsp_up(0, U_COMP_ACK, 5, 0, 0, 0, 0);
  tick();
  expect("legal victim SnpInv naming 0/0 while cluster 0 txn 0 waits for the line", 0);
}

static void legal_victim_then_retry(void) {
  start(8, 2);
  read_shared_miss(4, 0, 1, 0xb400, 111);
  /* a ReadUnique of the victim's line is retried after the victim's SnpInv named it */
  eh_ref_req(0, RU, 0, 0xb400, 1, 0, 0);
  tick();
  eh_ref_snp(4, S_INV, 30, 0xb400 >> 6, 0, 0);
  tick();
  eh_ref_rsp_dn(0, D_RETRY, 0, 0, 0, 0);
  tick();
  eh_ref_rsp_up(4, U_INV_ACK, 30, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(0, D_PCRD, 0, 0, 0, 0);
  tick();
  eh_ref_req(0, RU, 0, 0xb400, 0, 0, 0);
  tick();
  mem_read(30, 0xb400, 111, -1);
  comp_data(0, 0, 30, UC, 0, 111, -1);
  eh_ref_rsp_up(0, U_COMP_ACK, 30, 0, 0, 0, 0);
  tick();
  expect("legal retry of a request that a victim's SnpInv seemed to name", 0);
}

static void legal_victim_answered_then_retry(void) {
  start(8, 2);
  read_shared_miss(4, 0, 1, 0xb800, 112);
  eh_ref_req(0, RU, 0, 0xb800, 1, 0, 0);
  tick();
  eh_ref_snp(4, S_INV, 30, 0xb800 >> 6, 0, 0);
  tick();
  eh_ref_rsp_up(4, U_INV_ACK, 30, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(0, D_RETRY, 0, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(0, D_PCRD, 0, 0, 0, 0);
  tick();
  /* the re-sent request gets the victim's htid and finds the line I */
  eh_ref_req(0, RU, 0, 0xb800, 0, 0, 0);
  tick();
  mem_read(30, 0xb800, 112, -1);
  comp_data(0, 0, 30, UC, 0, 112, -1);
  eh_ref_rsp_up(0, U_COMP_ACK, 30, 0, 0, 0, 0);
  tick();
  expect("legal victim answered before the named request is retried, then its htid reused", 0);
}

static void legal_io_read_then_cluster_on_htid(void) {
  start(8, 2);
  eh_ref_io_ar(1, 3, 0xc000, 3, 4, 1);
  tick();
  mem_read(25, 0xc000, 120, -1);
  io_read_data(1, 3, 0xc000, 120);
  /* htid 25 now serves an Evict of another line */
  read_shared_miss(1, 8, 13, 0xc400, 121);
  eh_ref_req(1, EV, 8, 0xc400, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_COMP, 8, 25, 0, I);
  tick();
  expect("legal htid of an I/O read reused by an Evict", 0);
}

static void legal_io_read_writeback_beside_empty_write(void) {
  uint32_t w[4] = {0, 0, 0, 0};
  int b;
  start(8, 2);
  read_unique_miss(1, 0, 2, 0xd000, 130);

  /* a one-byte write with no strobe waits while an I/O read takes the owner's dirty line */
  eh_ref_io_aw(0, 13, 0xd023, 0, 0, 1);
  tick();
  eh_ref_io_w(0, w, 0, 1);
  tick();
  io_read_owned(1, 0, 25, 0xd000, 1, 131);

  /* the write's own snoop and its masked write of no byte */
  eh_ref_snp(1, S_INV, 5, 0xd000 >> 6, 8, 13);
  tick();
  eh_ref_rsp_up(1, U_INV_ACK, 5, 1, 0, 0, 0);
  tick();
  eh_ref_mem_aw(5, 0xd000, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    eh_ref_mem_w(w, 0, b == 3, 0);
    tick();
  }
  eh_ref_mem_b(5, 0);
  tick();
  eh_ref_io_b(0, 13, 0);
  tick();
  read_shared_miss(2, 0, 7, 0xd000, 131);
  expect("legal I/O read write-back beside an I/O write of no byte", 0);
}

static void legal_txn_reused_with_compack(void) {
  start(8, 2);
  eh_ref_req(3, RU, 0, 0xd000, 1, 0, 0);
  tick();
  mem_read(5, 0xd000, 130, -1);
  comp_data(3, 0, 5, UC, 0, 130, -1);
  /* CompAck and the next request on the same txn_id in one cycle, answers reported first */
  eh_ref_rsp_up(3, U_COMP_ACK, 5, 0, 0, 0, 0);
  eh_ref_req(3, RU, 0, 0xd400, 1, 0, 0);
  tick();
  mem_read(5, 0xd400, 131, -1);
  comp_data(3, 0, 5, UC, 0, 131, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 5, 0, 0, 0, 0);
  tick();
  expect("legal txn_id reused in the cycle of its CompAck", 0);
}

static void legal_forward_relayed_before_snp_resp(void) {
  start(8, 2);
  read_unique_miss(2, 0, 9, 0xe000, 140);
  eh_ref_req(3, RS, 6, 0xe000, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_SHARED, 12, 0xe000 >> 6, 3, 6);
  tick();
  data_up(2, UD_FWD, 12, SC, 0, 0, 0, 141);
  /* the line is relayed and acknowledged while the owner's SnpResp is still on its way */
  comp_data(3, 6, 12, SC, 0, 141, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 12, 0, 0, 0, 0);
  tick();
  eh_ref_rsp_up(2, U_SNP_RESP, 12, 1, 1, 1, 1);
  tick();
  mem_write(12, 0xe000, 141, -1);
  read_shared_miss(4, 1, 13, 0xe000, 141);
  expect("legal forward relayed before the owner's SnpResp", 0);
}

static void legal_forward_unique_relayed_first(void) {
  start(8, 2);
  read_unique_miss(2, 0, 9, 0xe400, 142);
  eh_ref_req(5, RU, 3, 0xe400, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_UNIQUE, 20, 0xe400 >> 6, 5, 3);
  tick();
  data_up(2, UD_FWD, 20, UDIRTY, 0, 0, 0, 143);
  comp_data(5, 3, 20, UDIRTY, 0, 143, -1);
  eh_ref_rsp_up(5, U_COMP_ACK, 20, 0, 0, 0, 0);
  tick();
  eh_ref_rsp_up(2, U_SNP_RESP, 20, 1, 1, 1, 0);
  tick();
  write_back(5, 4, 21, 0xe400, 144);
  expect("legal SnpFwdUnique relayed before the owner's SnpResp", 0);
}

/* SEQUENCES THE MODEL MUST FLAG */
static void bad_forward_relayed_early(void) {
  uint32_t w[4];
  int b;
  start(8, 2);
  read_unique_miss(2, 0, 9, 0xe800, 145);
  eh_ref_req(5, RU, 3, 0xe800, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_UNIQUE, 20, 0xe800 >> 6, 5, 3);
  tick();
  data_up_beats(2, UD_FWD, 20, UDIRTY, 0, 0, 0, 146, 2);
  /* relayed with two of the four beats in */
  comp_data(5, 3, 20, UDIRTY, 0, 146, -1);
  for (b = 2; b < 4; b++) {
    pattern(146, b, w);
    eh_ref_dat_up(2, UD_FWD, 20, b, UDIRTY, 0, 0, 0, 0, w);
    tick();
  }
  eh_ref_rsp_up(2, U_SNP_RESP, 20, 1, 1, 1, 0);
  eh_ref_rsp_up(5, U_COMP_ACK, 20, 0, 0, 0, 0);
  tick();
  expect("error: forwarded line relayed before all its beats were in", 1);
}

static void bad_forward_dirty_not_written(void) {
  start(8, 2);
  read_unique_miss(2, 0, 9, 0xec00, 147);
  eh_ref_req(3, RS, 6, 0xec00, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_SHARED, 12, 0xec00 >> 6, 3, 6);
  tick();
  data_up(2, UD_FWD, 12, SC, 0, 0, 0, 148);
  comp_data(3, 6, 12, SC, 0, 148, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 12, 0, 0, 0, 0);
  tick();
  eh_ref_rsp_up(2, U_SNP_RESP, 12, 1, 1, 1, 1);
  tick();
  expect("error: SnpResp says dirty after the relay and memory is never written", 1);
}
static void bad_clean_unique_sharer_missed(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x4400, 42);
  read_shared_miss(1, 1, 4, 0x4400, 42);
  read_shared_miss(2, 1, 5, 0x4400, 42);
  eh_ref_req(1, CU, 2, 0x4400, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_COMP, 2, 6, 1, UC);
  tick();
  eh_ref_snp(0, S_INV, 6, 0x4400 >> 6, 1, 2);
  tick();
  eh_ref_rsp_up(0, U_INV_ACK, 6, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_INV_ACK, 2, 6, 0, 0);
  tick();
  eh_ref_rsp_up(1, U_COMP_ACK, 6, 0, 0, 0, 0);
  tick();
  expect("error: CleanUnique Comp first, one of two sharers never snooped", 1);
}

static void bad_io_read_owner_missed(void) {
  start(8, 2);
  read_unique_miss(1, 0, 0, 0x9000, 90);
  io_read_owned(1, 11, 0, 0x9000, 1, 91);
  /* the old owner kept a copy, yet the ReadUnique snoops nobody */
  eh_ref_req(2, RU, 0, 0x9000, 1, 0, 0);
  tick();
  mem_read(0, 0x9000, 91, -1);
  comp_data(2, 0, 0, UC, 0, 91, -1);
  eh_ref_rsp_up(2, U_COMP_ACK, 0, 0, 0, 0, 0);
  tick();
  expect("error: ReadUnique after an I/O read leaves the old owner's copy", 1);
}

static void bad_victim_snp_inv_owner(void) {
  start(8, 2);
  read_unique_miss(3, 0, 2, 0xa800, 104);
  /* a victim must take the owner's data with SnpUnique */
  eh_ref_snp(3, S_INV, 29, 0xa800 >> 6, 0, 0);
  tick();
  eh_ref_rsp_up(3, U_INV_ACK, 29, 1, 0, 0, 0);
  tick();
  expect("error: victim SnpInv drops the owner's dirty line", 1);
}

static void bad_io_write_snoop_never_sent(void) {
  start(8, 2);
  read_shared_miss(0, 0, 2, 0xa400, 102);
  read_shared_miss(2, 0, 3, 0xa400, 102);
  io_write_data(1, 7, 0xa400, 103);
  eh_ref_snp(2, S_INV, 10, 0xa400 >> 6, 9, 7);
  tick();
  mem_write(10, 0xa400, 103, -1);
  eh_ref_rsp_up(2, U_INV_ACK, 10, 1, 0, 0, 0);
  tick();
  eh_ref_io_b(1, 7, 0);
  tick();
  read_shared_miss(1, 0, 11, 0xa400, 103);
  expect("error: I/O write done and the line read while a sharer was never invalidated", 1);
}

static void bad_completion_on_other_htid(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x4c00, 44);
  read_shared_miss(1, 0, 4, 0x4c00, 44);
  eh_ref_req(1, CU, 0, 0x4c00, 1, 0, 0);
  tick();
  eh_ref_snp(0, S_INV, 6, 0x4c00 >> 6, 1, 0);
  tick();
  eh_ref_rsp_up(0, U_INV_ACK, 6, 1, 0, 0, 0);
  tick();
  /* the Comp and relay come from a tracker that sent no snoop */
  eh_ref_rsp_dn(1, D_COMP, 0, 9, 1, UC);
  tick();
  eh_ref_rsp_dn(1, D_INV_ACK, 0, 9, 0, 0);
  tick();
  eh_ref_rsp_up(1, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  expect("error: CleanUnique completed by a tracker other than the one that snooped", 1);
}

static void bad_io_read_cut_short(void) {
  uint32_t w[4];
  start(8, 2);
  eh_ref_io_ar(1, 3, 0xc000, 3, 4, 1);
  tick();
  mem_read(25, 0xc000, 120, -1);
  pattern(120, 0, w);
  eh_ref_io_r(1, 3, w, 0, 0);
  tick();
  read_shared_miss(1, 8, 13, 0xc400, 121);
  eh_ref_req(1, EV, 8, 0xc400, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_COMP, 8, 25, 0, I);
  tick();
  expect("error: htid of an I/O read reused before the line was sent", 1);
}

static void bad_txn_reused_early(void) {
  start(8, 2);
  eh_ref_req(3, RU, 0, 0xd000, 1, 0, 0);
  tick();
  mem_read(5, 0xd000, 130, -1);
  comp_data(3, 0, 5, UC, 0, 130, -1);
  eh_ref_req(3, RU, 0, 0xd400, 1, 0, 0);
  tick();
  eh_ref_rsp_up(3, U_COMP_ACK, 5, 0, 0, 0, 0);
  tick();
  expect("error: txn_id reused before the CompAck", 1);
}
static void bad_ack_count(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x2000, 21);
  read_shared_miss(1, 1, 4, 0x2000, 21);
  read_unique_shared(2, 5, 9, 0x2000, 0x3, 21, 1);
  expect("error: ack_count 1 with two SnpInv sent", 1);
}

static void bad_missed_sharer(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x2000, 21);
  read_shared_miss(1, 1, 4, 0x2000, 21);
  read_unique_shared(2, 5, 9, 0x2000, 0x1, 21, -1);
  expect("error: unique grant with a sharer never snooped", 1);
}

static void bad_stale_data(void) {
  start(8, 2);
  read_unique_shared(2, 5, 9, 0x3000, 0, 31, 0);
  /* the owner may have written the line, yet memory data is returned */
  eh_ref_req(3, RS, 6, 0x3000, 1, 0, 0);
  tick();
  mem_read(12, 0x3000, 31, -1);
  comp_data(3, 6, 12, SC, 0, 31, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 12, 0, 0, 0, 0);
  tick();
  expect("error: ReadShared of an owned line served from memory", 1);
}

static void bad_forward_data(void) {
  start(8, 2);
  read_unique_shared(2, 5, 9, 0x3000, 0, 31, 0);
  eh_ref_req(3, RS, 6, 0x3000, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_SHARED, 12, 0x3000 >> 6, 3, 6);
  tick();
  data_up(2, UD_FWD, 12, SC, 0, 0, 0, 32);
  eh_ref_rsp_up(2, U_SNP_RESP, 12, 1, 1, 1, 1);
  tick();
  comp_data(3, 6, 12, SC, 0, 31, -1);
  mem_write(12, 0x3000, 32, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 12, 0, 0, 0, 0);
  tick();
  expect("error: forwarded line relayed with old data", 1);
}

static void bad_missing_completion(void) {
  start(8, 2);
  eh_ref_req(0, RS, 1, 0x1000, 1, 0, 0);
  tick();
  mem_read(3, 0x1000, 11, -1);
  expect("error: request never completed", 1);
}

static void bad_duplicate_completion(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x1000, 11);
  comp_data(0, 1, 3, SC, 0, 11, -1);
  expect("error: second CompData for one request", 1);
}

static void bad_early_relay(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0x2400, 22);
  eh_ref_req(2, RU, 5, 0x2400, 1, 0, 0);
  tick();
  eh_ref_snp(0, S_INV, 9, 0x2400 >> 6, 2, 5);
  tick();
  eh_ref_rsp_dn(2, D_INV_ACK, 5, 9, 0, 0);
  tick();
  eh_ref_rsp_up(0, U_INV_ACK, 9, 1, 0, 0, 0);
  tick();
  mem_read(9, 0x2400, 22, -1);
  comp_data(2, 5, 9, UC, 1, 22, -1);
  eh_ref_rsp_up(2, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  expect("error: InvAck relayed before the sharer answered", 1);
}

static void bad_memory_write(void) {
  start(8, 2);
  read_unique_shared(2, 5, 9, 0x3000, 0, 31, 0);
  eh_ref_req(2, WB, 6, 0x3000, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(2, D_DBID, 6, 10, 0, 0);
  tick();
  data_up(2, UD_WRITE, 10, 0, 0, 0, 1, 33);
  mem_write(10, 0x3000, 34, -1);
  expect("error: WriteBack data changed on its way to memory", 1);
}

static void bad_stale_writeback_written(void) {
  start(8, 2);
  read_unique_shared(2, 5, 9, 0x3000, 0, 31, 0);
  read_shared_forward(3, 6, 12, 0x3000, 2, 32);
  eh_ref_req(2, WB, 6, 0x3000, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(2, D_DBID, 6, 10, 0, 0);
  tick();
  data_up(2, UD_WRITE, 10, 0, 0, 0, 0, 32);
  mem_write(10, 0x3000, 32, -1);
  expect("error: WriteBack with still_valid 0 written to memory", 1);
}

static void bad_credit(void) {
  start(8, 2);
  eh_ref_rsp_dn(3, D_PCRD, 0, 0, 0, 0);
  tick();
  expect("error: PCrdGrant with no retry owed", 1);
}

static void bad_retry_never_granted(void) {
  start(8, 2);
  eh_ref_req(3, RS, 7, 0x5000, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_RETRY, 7, 0, 0, 0);
  tick();
  expect("error: retried request never granted a credit", 1);
}

static void bad_poison_lost(void) {
  start(8, 2);
  eh_ref_req(0, RS, 1, 0x6000, 1, 0, 0);
  tick();
  mem_read(3, 0x6000, 61, 2);
  comp_data(0, 1, 3, SC, 0, 61, -1);
  eh_ref_rsp_up(0, U_COMP_ACK, 3, 0, 0, 0, 0);
  tick();
  expect("error: poisoned memory beat delivered clean", 1);
}

static void bad_snoop_kind(void) {
  start(8, 2);
  read_unique_shared(2, 5, 9, 0x3000, 0, 31, 0);
  eh_ref_req(3, RS, 6, 0x3000, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_INV, 12, 0x3000 >> 6, 3, 6);
  tick();
  eh_ref_rsp_up(2, U_INV_ACK, 12, 1, 0, 0, 0);
  tick();
  mem_read(12, 0x3000, 31, -1);
  comp_data(3, 6, 12, SC, 0, 31, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 12, 0, 0, 0, 0);
  tick();
  expect("error: SnpInv to the dirty owner for a ReadShared", 1);
}

static void bad_early_reuse(void) {
  start(8, 2);
  read_unique_shared(2, 5, 9, 0x3000, 0, 31, 0);
  eh_ref_req(3, RS, 6, 0x3000, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_SHARED, 12, 0x3000 >> 6, 3, 6);
  tick();
  data_up(2, UD_FWD, 12, SC, 0, 0, 0, 32);
  comp_data(3, 6, 12, SC, 0, 32, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 12, 0, 0, 0, 0);
  tick();
  /* the tracker is reused before the owner's SnpResp */
  eh_ref_req(4, RS, 1, 0x9000, 1, 0, 0);
  tick();
  mem_read(12, 0x9000, 91, -1);
  expect("error: htid reused before the owner's SnpResp", 1);
}

static void bad_atomic_value(void) {
  uint32_t operand[4] = {5, 0, 0, 0};
  uint32_t old[4] = {0, 0, 0, 0};
  start(8, 2);
  eh_ref_req(0, AT, 2, 0x7010, 1, 0, 1);
  tick();
  mem_read(5, 0x7000, 71, -1);
  eh_ref_rsp_dn(0, D_DBID, 2, 5, 0, 0);
  tick();
  eh_ref_dat_up(0, UD_ATOMIC, 5, 0, 0, 0, 0, 0, 0, operand);
  tick();
  eh_ref_dat_dn(0, DD_ATOMIC, 2, 5, 0, 0, 0, 0, 0, old);
  tick();
  mem_write(5, 0x7000, 71, -1);
  expect("error: atomic returns a wrong old value and writes the old line", 1);
}

static void bad_io_read(void) {
  uint32_t w[4];
  int b;
  start(8, 2);
  eh_ref_io_ar(0, 2, 0x8000, 3, 4, 1);
  tick();
  mem_read(18, 0x8000, 81, -1);
  for (b = 0; b < 4; b++) {
    pattern(82, b, w);
    eh_ref_io_r(0, 2, w, 0, b == 3);
    tick();
  }
  expect("error: I/O read returns other data than memory", 1);
}

static void bad_io_write_lost(void) {
  uint32_t w[4];
  int b;
  start(8, 2);
  read_shared_miss(1, 1, 3, 0x8000, 80);
  eh_ref_io_aw(1, 3, 0x8000, 3, 4, 1);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(81, b, w);
    eh_ref_io_w(1, w, 0xffff, b == 3);
    tick();
  }
  mem_write(17, 0x8000, 81, -1);
  eh_ref_io_b(1, 3, 0);
  tick();
  expect("error: I/O write leaves a sharer holding the old line", 1);
}

/* ERR WAYS AND FENCING */
static void legal_broadcast_dirty_recovered(void) {
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xa000, 101);
  eh_ref_err_set(0xa000 >> 6);
  eh_ref_req(3, RS, 2, 0xa000, 1, 0, 0);
  tick();
  broadcast(9, 0xa000, 0xf7 & ~0x04u, 0);
  eh_ref_snp(2, S_UNIQUE, 9, 0xa000 >> 6, 0, 0);
  tick();
  data_up(2, UD_SNP_DATA, 9, 0, 1, 0, 0, 102);
  mem_write(9, 0xa000, 102, -1);
  comp_data(3, 2, 9, SC, 0, 102, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  read_shared_miss(4, 1, 10, 0xa000, 102);
  expect("legal broadcast brings a dirty line back", 0);
}

static void legal_broadcast_clean_unique(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0xa400, 103);
  read_shared_miss(1, 1, 4, 0xa400, 103);
  eh_ref_err_set(0xa400 >> 6);
  eh_ref_req(1, CU, 2, 0xa400, 1, 0, 0);
  tick();
  broadcast(6, 0xa400, 0xff, 0x03);
  mem_read(6, 0xa400, 103, -1);
  comp_data(1, 2, 6, UC, 0, 103, -1);
  eh_ref_rsp_up(1, U_COMP_ACK, 6, 0, 0, 0, 0);
  tick();
  expect("legal CleanUnique in an ERR set answered with CompData", 0);
}

static void legal_fence_sharer(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0xb000, 111);
  read_shared_miss(1, 1, 4, 0xb000, 111);
  eh_ref_req(2, RU, 5, 0xb000, 1, 0, 0);
  tick();
  eh_ref_snp(0, S_INV, 9, 0xb000 >> 6, 2, 5);
  eh_ref_snp(1, S_INV, 9, 0xb000 >> 6, 2, 5);
  tick();
  mem_read(9, 0xb000, 111, -1);
  eh_ref_rsp_up(1, U_INV_ACK, 9, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(2, D_INV_ACK, 5, 9, 0, 0);
  hang(0);
  eh_ref_rsp_dn(2, D_INV_ACK, 5, 9, 0, 0);
  tick();
  comp_data(2, 5, 9, UC, 2, 111, -1);
  eh_ref_rsp_up(2, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  expect("legal hung sharer answered on its behalf", 0);
}

static void legal_fence_forward_cut(void) {
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xb400, 112);
  eh_ref_req(3, RS, 6, 0xb400, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_SHARED, 12, 0xb400 >> 6, 3, 6);
  tick();
  data_up_beats(2, UD_FWD, 12, SC, 0, 0, 0, 113, 2);
  hang(2);
  comp_data_mask(3, 6, 12, SC, 0, 113, 0xc);
  mem_write_mask(12, 0xb400, 113, 0xc);
  eh_ref_rsp_up(3, U_COMP_ACK, 12, 0, 0, 0, 0);
  tick();
  expect("legal forward cut after two beats, the rest poisoned", 0);
}

static void legal_fence_lost_lines(void) {
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xb800, 114);
  read_unique_miss(2, 2, 5, 0xbc00, 115);
  hang(2);
  eh_ref_req(3, RS, 1, 0xb800, 1, 0, 0);
  tick();
  comp_data_mask(3, 1, 7, SC, 0, 116, 0xf);
  mem_write_mask(7, 0xb800, 116, 0xf);
  eh_ref_rsp_up(3, U_COMP_ACK, 7, 0, 0, 0, 0);
  tick();
  mem_write_mask(30, 0xbc00, 117, 0xf);
  eh_ref_req(4, RS, 1, 0xbc00, 1, 0, 0);
  tick();
  mem_read_mask(8, 0xbc00, 117, 0xf);
  comp_data_mask(4, 1, 8, SC, 0, 117, 0xf);
  eh_ref_rsp_up(4, U_COMP_ACK, 8, 0, 0, 0, 0);
  tick();
  eh_ref_readmit(2);
  read_shared_miss(2, 1, 9, 0xc000, 118);
  expect("legal lines of a fenced owner poisoned on access and by reclaim, then re-admission", 0);
}

static void legal_fence_err_broadcast(void) {
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xc400, 119);
  eh_ref_err_set(0xc400 >> 6);
  hang(2);
  eh_ref_req(3, RS, 2, 0xc400, 1, 0, 0);
  tick();
  broadcast(9, 0xc400, 0xf3, 0);
  mem_read(9, 0xc400, 119, -1);
  comp_data_mask(3, 2, 9, SC, 0, 119, 0xf);
  mem_write_mask(9, 0xc400, 119, 0xf);
  eh_ref_rsp_up(3, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  expect("legal broadcast after a fence finds no holder and serves poison", 0);
}

static void legal_fence_requester_without_compack(void) {
  start(8, 2);
  eh_ref_req(2, RU, 1, 0xc800, 1, 0, 0);
  tick();
  mem_read(4, 0xc800, 131, -1);
  comp_data(2, 1, 4, UC, 0, 131, -1);
  hang(2);
  eh_ref_req(3, RS, 2, 0xc800, 1, 0, 0);
  tick();
  comp_data_mask(3, 2, 5, SC, 0, 132, 0xf);
  mem_write_mask(5, 0xc800, 132, 0xf);
  eh_ref_rsp_up(3, U_COMP_ACK, 5, 0, 0, 0, 0);
  tick();
  expect("legal requester fenced before its CompAck, its line served poisoned", 0);
}

static void legal_fence_compdata_after_hang(void) {
  start(8, 2);
  eh_ref_req(2, RU, 1, 0xe400, 1, 0, 0);
  tick();
  mem_read(4, 0xe400, 126, -1);
  hang(2);
  comp_data(2, 1, 4, UC, 0, 126, -1);
  mem_write_mask(30, 0xe400, 127, 0xf);
  eh_ref_req(3, RS, 1, 0xe400, 1, 0, 0);
  tick();
  mem_read_mask(8, 0xe400, 127, 0xf);
  comp_data_mask(3, 1, 8, SC, 0, 127, 0xf);
  eh_ref_rsp_up(3, U_COMP_ACK, 8, 0, 0, 0, 0);
  tick();
  eh_ref_readmit(2);
  expect("legal ReadUnique granted after its requester hung, line reclaimed poisoned", 0);
}

static void bad_fence_compdata_after_hang_clean(void) {
  start(8, 2);
  eh_ref_req(2, RU, 1, 0xe800, 1, 0, 0);
  tick();
  mem_read(4, 0xe800, 128, -1);
  hang(2);
  comp_data(2, 1, 4, UC, 0, 128, -1);
  eh_ref_req(3, RS, 1, 0xe800, 1, 0, 0);
  tick();
  mem_read(8, 0xe800, 128, -1);
  comp_data(3, 1, 8, SC, 0, 128, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 8, 0, 0, 0, 0);
  tick();
  eh_ref_readmit(2);
  expect("error: line granted unique to a hung cluster served without poison", 1);
}

static void bad_broadcast_without_err(void) {
  start(8, 2);
  eh_ref_req(3, RS, 2, 0xd000, 1, 0, 0);
  tick();
  broadcast(9, 0xd000, 0xf7, 0);
  mem_read(9, 0xd000, 121, -1);
  comp_data(3, 2, 9, SC, 0, 121, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  expect("error: broadcast in a set without an ERR way", 1);
}

static void bad_broadcast_missed_cluster(void) {
  start(8, 2);
  eh_ref_err_set(0xd400 >> 6);
  eh_ref_req(3, RS, 2, 0xd400, 1, 0, 0);
  tick();
  broadcast(9, 0xd400, 0xd7, 0);
  mem_read(9, 0xd400, 122, -1);
  comp_data(3, 2, 9, SC, 0, 122, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  expect("error: broadcast leaves out a live cluster", 1);
}

static void bad_clean_unique_err_comp(void) {
  start(8, 2);
  read_shared_miss(0, 1, 3, 0xd800, 123);
  read_shared_miss(1, 1, 4, 0xd800, 123);
  eh_ref_err_set(0xd800 >> 6);
  eh_ref_req(1, CU, 2, 0xd800, 1, 0, 0);
  tick();
  broadcast(6, 0xd800, 0xff, 0x03);
  eh_ref_rsp_dn(1, D_COMP, 2, 6, 0, UC);
  tick();
  eh_ref_rsp_up(1, U_COMP_ACK, 6, 0, 0, 0, 0);
  tick();
  expect("error: CleanUnique in an ERR set answered with Comp", 1);
}

/*
 * Cluster 6's ReadUnique of 0xe800 reads memory, and its relayed InvAck leaves after cluster 6 hangs, so the
 * line is lost before the read data returns unpoisoned. Cluster 7 then gets the line poisoned, the poisoned
 * write follows its grant, and it evicts the line. Cluster 5 reads it back poisoned and, as a clean owner,
 * forwards it poisoned to cluster 0.
 */
static void legal_fence_read_data_after_loss(void) {
  uint32_t line = 0xe800 >> 6, w[4], zero[4] = {0, 0, 0, 0};
  int b;
  start(8, 2);
  read_shared_miss(5, 1, 3, 0xe800, 131);
  eh_ref_req(6, RU, 2, 0xe800, 1, 0, 0);
  tick();
  eh_ref_req(7, RU, 0, 0xe800, 1, 0, 0);
  tick();
  eh_ref_mem_ar(2, 0xe800, 3, 4, 1);
  tick();
  hang(6);
  eh_ref_snp(5, S_INV, 2, line, 6, 2);
  tick();
  eh_ref_rsp_up(5, U_INV_ACK, 2, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(6, D_INV_ACK, 2, 2, 0, 0);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(131, b, w);
    eh_ref_mem_r(2, w, 0, b == 3, 0);
    tick();
  }

  /* next access of the lost line */
  for (b = 0; b < 4; b++) {
    eh_ref_dat_dn(7, DD_COMP_DATA, 0, 9, b, UC, 0, 0, 1, zero);
    tick();
  }
  eh_ref_mem_aw(9, 0xe800, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    eh_ref_mem_w(zero, 0xffff, b == 3, 1);
    tick();
  }
  eh_ref_mem_b(9, 0);
  eh_ref_rsp_up(7, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  eh_ref_req(7, EV, 1, 0xe800, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(7, D_COMP, 1, 10, 0, I);
  tick();

  /* read back poisoned, then forwarded by a clean owner */
  eh_ref_req(5, RU, 2, 0xe800, 1, 0, 0);
  tick();
  eh_ref_mem_ar(11, 0xe800, 3, 4, 1);
  tick();
  for (b = 0; b < 4; b++) {
    eh_ref_mem_r(11, zero, 0, b == 3, 1);
    tick();
  }
  for (b = 0; b < 4; b++) {
    eh_ref_dat_dn(5, DD_COMP_DATA, 2, 11, b, UC, 0, 0, 1, zero);
    tick();
  }
  eh_ref_rsp_up(5, U_COMP_ACK, 11, 0, 0, 0, 0);
  tick();
  eh_ref_req(0, RU, 0, 0xe800, 1, 0, 0);
  tick();
  eh_ref_snp(5, S_FWD_UNIQUE, 12, line, 0, 0);
  tick();
  for (b = 0; b < 4; b++) {
    eh_ref_dat_up(5, UD_FWD, 12, b, UC, 0, 0, 0, 1, zero);
    tick();
  }
  eh_ref_rsp_up(5, U_SNP_RESP, 12, 1, 0, 1, 0);
  tick();
  for (b = 0; b < 4; b++) {
    eh_ref_dat_dn(0, DD_COMP_DATA, 0, 12, b, UC, 0, 0, 1, zero);
    tick();
  }
  eh_ref_rsp_up(0, U_COMP_ACK, 12, 0, 0, 0, 0);
  tick();
  expect("legal lost line whose earlier memory read returns afterwards, later forwarded poisoned by a clean owner",
         0);
}

/*
 * Cluster 2 owns 0xf400 with its Evict open when it hangs, so the line may still be clean in memory. Cluster 1's
 * ReadUnique was looked up first and its forward to cluster 2 is answered poisoned, which settles the line as
 * lost while cluster 1 already owns it. Cluster 1 then forwards the poisoned line as a clean owner.
 */
static void legal_fence_evict_open_forward_poisoned(void) {
  uint32_t line = 0xf400 >> 6, zero[4] = {0, 0, 0, 0};
  int b;
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xf400, 151);
  eh_ref_req(1, RU, 4, 0xf400, 1, 0, 0);
  tick();
  eh_ref_req(2, EV, 0, 0xf400, 1, 0, 0);
  tick();
  hang(2);
  eh_ref_snp(2, S_FWD_UNIQUE, 15, line, 1, 4);
  tick();

  /* poisoned grant ahead of the poisoned write */
  for (b = 0; b < 4; b++) {
    eh_ref_dat_dn(1, DD_COMP_DATA, 4, 15, b, UC, 0, 0, 1, zero);
    tick();
  }
  eh_ref_rsp_up(1, U_COMP_ACK, 15, 0, 0, 0, 0);
  eh_ref_mem_aw(15, 0xf400, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    eh_ref_mem_w(zero, 0xffff, b == 3, 1);
    tick();
  }
  eh_ref_mem_b(15, 0);
  tick();

  /* clean owner forwards the poisoned line */
  eh_ref_req(0, RS, 3, 0xf400, 1, 0, 0);
  tick();
  eh_ref_snp(1, S_FWD_SHARED, 7, line, 0, 3);
  tick();
  eh_ref_rsp_up(1, U_SNP_RESP, 7, 1, 0, 1, 1);
  for (b = 0; b < 4; b++) {
    eh_ref_dat_up(1, UD_FWD, 7, b, SC, 0, 0, 0, 1, zero);
    tick();
  }
  for (b = 0; b < 4; b++) {
    eh_ref_dat_dn(0, DD_COMP_DATA, 3, 7, b, SC, 0, 0, 1, zero);
    tick();
  }
  eh_ref_rsp_up(0, U_COMP_ACK, 7, 0, 0, 0, 0);
  tick();
  expect("legal open Evict at a hang, line then forwarded poisoned to the next owner and on by it as a clean owner",
         0);
}

static void bad_lost_line_clean(void) {
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xdc00, 124);
  hang(2);
  eh_ref_req(3, RS, 1, 0xdc00, 1, 0, 0);
  tick();
  mem_read(7, 0xdc00, 124, -1);
  comp_data(3, 1, 7, SC, 0, 124, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 7, 0, 0, 0, 0);
  tick();
  expect("error: line of a fenced owner served without poison", 1);
}

static void evict_completed_after_hang(unsigned read_seed) {
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xd400, 141);
  eh_ref_req(2, EV, 2, 0xd400, 1, 0, 0);
  tick();
  hang(2);
  eh_ref_rsp_dn(2, D_COMP, 2, 5, 0, I);
  tick();
  eh_ref_io_ar(0, 3, 0xd400, 3, 4, 1);
  tick();
  mem_read(6, 0xd400, 141, -1);
  io_read_data(0, 3, 0xd400, read_seed);
}

static void legal_fence_evict_after_hang(void) {
  evict_completed_after_hang(141);
  expect("legal Evict completed after its requester hung, line read clean", 0);
}

static void bad_fence_evict_after_hang_stale(void) {
  evict_completed_after_hang(142);
  expect("error: I/O read after a hung cluster's Evict returns other data", 1);
}

static void bad_fence_err_clean(void) {
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xe000, 125);
  eh_ref_err_set(0xe000 >> 6);
  hang(2);
  eh_ref_req(3, RS, 2, 0xe000, 1, 0, 0);
  tick();
  broadcast(9, 0xe000, 0xf3, 0);
  mem_read(9, 0xe000, 125, -1);
  comp_data(3, 2, 9, SC, 0, 125, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
  expect("error: broadcast after a fence serves stale memory", 1);
}

/* TWO SLICES
 * Pages of 4 KiB alternate by parity: 0x0000 and 0x3000 are slice 0, 0x1000 and 0xb000 slice 1.
 * Slice 1's trackers are htids 32 to 63, and memory IDs are the same numbers.
 */
static void start_slices(int slices) {
  eh_ref_init(8, 2);
  eh_ref_set_slices(slices);
  cycle = 0;
  tick();
}

static void start_x2(void) {
  start_slices(2);
}

static void legal_x2_both_slices(void) {
  start_x2();
  read_shared_miss(0, 1, 3, 0x3040, 201);
  read_shared_miss(1, 2, 35, 0x1040, 202);
  read_unique_shared(2, 3, 36, 0x1040, 0x2, 202, -1);
  write_back(2, 4, 40, 0x1040, 203);
  expect("legal two-slice reads and write-back, each at the slice of its line", 0);
}

static void bad_x2_wrong_slice(void) {
  start_x2();
  read_shared_miss(0, 1, 3, 0x1080, 204);
  expect("error: two-slice line served by a tracker of the other slice", 1);
}

static void bad_x2_memory_id_slice(void) {
  start_x2();
  eh_ref_io_ar(0, 2, 0x10c0, 3, 4, 1);
  tick();
  mem_read(5, 0x10c0, 205, -1);
  io_read_data(0, 2, 0x10c0, 205);
  expect("error: two-slice memory read of a slice-1 line with a slice-0 ID", 1);
}

static void legal_x2_retry_per_slice(void) {
  start_x2();
  eh_ref_req(3, RS, 7, 0x1100, 1, 0, 0);
  eh_ref_req(4, RS, 2, 0x3100, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_RETRY, 7, 32, 0, 0);
  eh_ref_rsp_dn(4, D_RETRY, 2, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(4, D_PCRD, 0, 0, 0, 0);
  eh_ref_rsp_dn(3, D_PCRD, 0, 33, 0, 0);
  tick();
  eh_ref_req(3, RS, 7, 0x1100, 0, 0, 0);
  eh_ref_req(4, RS, 2, 0x3100, 0, 0, 0);
  tick();
  mem_read(34, 0x1100, 206, -1);
  comp_data(3, 7, 34, SC, 0, 206, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 34, 0, 0, 0, 0);
  mem_read(2, 0x3100, 207, -1);
  comp_data(4, 2, 2, SC, 0, 207, -1);
  eh_ref_rsp_up(4, U_COMP_ACK, 2, 0, 0, 0, 0);
  tick();
  expect("legal two-slice retries, each granted and re-sent with a credit of its own slice", 0);
}

static void bad_x2_retry_wrong_slice(void) {
  start_x2();
  eh_ref_req(3, RS, 7, 0x1140, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_RETRY, 7, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_PCRD, 0, 0, 0, 0);
  tick();
  eh_ref_req(3, RS, 7, 0x1140, 0, 0, 0);
  tick();
  mem_read(34, 0x1140, 208, -1);
  comp_data(3, 7, 34, SC, 0, 208, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 34, 0, 0, 0, 0);
  tick();
  expect("error: two-slice RetryAck from the slice that does not own the line", 1);
}

static void bad_x2_grant_other_slice(void) {
  start_x2();
  eh_ref_req(3, RS, 7, 0x1180, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_RETRY, 7, 32, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_PCRD, 0, 0, 0, 0);
  tick();
  expect("error: two-slice PCrdGrant from a slice that owes no credit", 1);
}

static void bad_x2_resend_other_slice_credit(void) {
  start_x2();
  eh_ref_req(3, RS, 7, 0x11c0, 1, 0, 0);
  eh_ref_req(3, RS, 8, 0x31c0, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_RETRY, 7, 32, 0, 0);
  eh_ref_rsp_dn(3, D_RETRY, 8, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(3, D_PCRD, 0, 32, 0, 0);
  tick();
  eh_ref_req(3, RS, 8, 0x31c0, 0, 0, 0);
  tick();
  expect("error: two-slice request re-sent with a credit of the other slice", 1);
}

static void legal_x2_err_set_per_slice(void) {
  start_x2();
  eh_ref_err_line(0x20040 >> 6);
  eh_ref_req(3, RS, 2, 0x20040, 1, 0, 0);
  tick();
  broadcast(41, 0x20040, 0xf7, 0);
  mem_read(41, 0x20040, 209, -1);
  comp_data(3, 2, 41, SC, 0, 209, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 41, 0, 0, 0, 0);
  tick();
  expect("legal two-slice broadcast in a set with an ERR way of its own slice", 0);
}

static void bad_x2_err_set_other_slice(void) {
  start_x2();
  eh_ref_err_line(0x0040 >> 6);
  eh_ref_req(3, RS, 2, 0x20040, 1, 0, 0);
  tick();
  broadcast(41, 0x20040, 0xf7, 0);
  mem_read(41, 0x20040, 210, -1);
  comp_data(3, 2, 41, SC, 0, 210, -1);
  eh_ref_rsp_up(3, U_COMP_ACK, 41, 0, 0, 0, 0);
  tick();
  expect("error: two-slice broadcast where only the same set of the other slice has an ERR way", 1);
}

static void legal_x2_fence_both_slices(void) {
  start_x2();
  read_unique_miss(2, 1, 36, 0xb800, 211);
  read_unique_miss(2, 2, 4, 0x3800, 212);
  hang(2);
  eh_ref_req(3, RS, 1, 0xb800, 1, 0, 0);
  eh_ref_req(4, RS, 1, 0x3800, 1, 0, 0);
  tick();
  comp_data_mask(3, 1, 39, SC, 0, 213, 0xf);
  mem_write_mask(39, 0xb800, 213, 0xf);
  eh_ref_rsp_up(3, U_COMP_ACK, 39, 0, 0, 0, 0);
  comp_data_mask(4, 1, 7, SC, 0, 214, 0xf);
  mem_write_mask(7, 0x3800, 214, 0xf);
  eh_ref_rsp_up(4, U_COMP_ACK, 7, 0, 0, 0, 0);
  tick();
  eh_ref_readmit(2);
  read_shared_miss(2, 1, 40, 0xbc00, 215);
  read_shared_miss(2, 2, 9, 0x3c00, 216);
  expect("legal two-slice fence loses the owner's lines in both slices, then joint re-admission", 0);
}

static void bad_x2_fence_one_slice(void) {
  start_x2();
  read_unique_miss(2, 1, 36, 0xb840, 217);
  read_unique_miss(2, 2, 4, 0x3840, 218);
  hang(2);
  eh_ref_req(3, RS, 1, 0xb840, 1, 0, 0);
  eh_ref_req(4, RS, 1, 0x3840, 1, 0, 0);
  tick();
  comp_data_mask(3, 1, 39, SC, 0, 219, 0xf);
  mem_write_mask(39, 0xb840, 219, 0xf);
  eh_ref_rsp_up(3, U_COMP_ACK, 39, 0, 0, 0, 0);
  mem_read(7, 0x3840, 218, -1);
  comp_data(4, 1, 7, SC, 0, 218, -1);
  eh_ref_rsp_up(4, U_COMP_ACK, 7, 0, 0, 0, 0);
  tick();
  expect("error: two-slice fence where slice 0 serves the lost line clean", 1);
}

/*
 * A 64-bit atomic add of 5 at 0x3010 (slice 0, htid 5) whose AtomicData is seen only after htid 5 serves a
 * ReadShared of cluster 1. With overtake set, a later ReadShared of cluster 0 gets its CompData first.
 * Without deliver, the AtomicData never comes.
 */
static void atomic_data_after_reuse(int slices, int overtake, int wrong_value, int deliver) {
  uint32_t operand[4] = {5, 0, 0, 0};
  uint32_t old[4] = {0, 0, 0, 0};
  uint32_t w[4];
  uint64_t sum;
  int b;
  start_slices(slices);

  eh_ref_req(0, AT, 2, 0x3010, 1, 0, 1);
  tick();
  mem_read(5, 0x3000, 81, -1);
  eh_ref_rsp_dn(0, D_DBID, 2, 5, 0, 0);
  tick();
  eh_ref_dat_up(0, UD_ATOMIC, 5, 0, 0, 0, 0, 0, 0, operand);
  tick();

  pattern(81, 1, w);
  old[0] = w[0] ^ (uint32_t)wrong_value;
  old[1] = w[1];
  sum = (((uint64_t)w[1] << 32) | w[0]) + 5;
  eh_ref_mem_aw(5, 0x3000, 3, 4, 1);
  for (b = 0; b < 4; b++) {
    pattern(81, b, w);
    if (b == 1) {
      w[0] = (uint32_t)sum;
      w[1] = (uint32_t)(sum >> 32);
    }
    eh_ref_mem_w(w, 0xffff, b == 3, 0);
    tick();
  }
  eh_ref_mem_b(5, 0);
  tick();

  read_shared_miss(1, 4, 5, 0x3080, 82);
  if (overtake) read_shared_miss(0, 3, 6, 0x3100, 83);
  if (deliver) eh_ref_dat_dn(0, DD_ATOMIC, 2, 5, 0, 0, 0, 0, 0, old);
  tick();
}

static void legal_x2_atomic_data_waits_in_split(void) {
  atomic_data_after_reuse(2, 0, 0, 1);
  expect("legal two-slice AtomicData reaches the cluster after its htid serves a new request", 0);
}

static void bad_x2_atomic_data_overtaken(void) {
  atomic_data_after_reuse(2, 1, 0, 1);
  expect("error: two-slice CompData of a later request overtakes the AtomicData waiting in the split", 1);
}

static void bad_x2_atomic_data_waits_wrong_value(void) {
  atomic_data_after_reuse(2, 0, 1, 1);
  expect("error: two-slice AtomicData that waited in the split carries a wrong old value", 1);
}

static void bad_x2_atomic_data_never_arrives(void) {
  atomic_data_after_reuse(2, 0, 0, 0);
  expect("error: two-slice AtomicData parked at the reuse of its htid never arrives", 1);
}

static void legal_x2_misaligned_atomic_waits_in_split(void) {
  uint32_t operand[4] = {5, 0, 0, 0};
  uint32_t none[4] = {0, 0, 0, 0};
  start_x2();
  eh_ref_req(0, AT, 2, 0x3011, 1, 0, 0);
  tick();
  eh_ref_rsp_dn(0, D_DBID, 2, 5, 0, 0);
  tick();
  eh_ref_dat_up(0, UD_ATOMIC, 5, 0, 0, 0, 0, 0, 0, operand);
  tick();
  read_shared_miss(1, 4, 5, 0x3080, 86);
  eh_ref_dat_dn(0, DD_ATOMIC, 2, 5, 0, 0, 0, 1, 0, none);
  tick();
  expect("legal two-slice misaligned AtomicData with err reaches the cluster after its htid serves a new request", 0);
}

/*
 * Cluster 1 evicts its shared copy of 0x3040 (slice 0) on htid 4, whose Comp is seen only after htid 4
 * serves cluster 2's ReadUnique of the same line, which snooped nobody.
 */
static void evict_comp_after_reuse(int slices) {
  start_slices(slices);
  read_shared_miss(1, 1, 3, 0x3040, 87);
  eh_ref_req(1, EV, 2, 0x3040, 1, 0, 0);
  tick();
  eh_ref_req(2, RU, 5, 0x3040, 1, 0, 0);
  tick();
  mem_read(4, 0x3040, 87, -1);
  comp_data(2, 5, 4, UC, 0, 87, -1);
  eh_ref_rsp_dn(1, D_COMP, 2, 4, 0, I);
  tick();
  eh_ref_rsp_up(2, U_COMP_ACK, 4, 0, 0, 0, 0);
  tick();
}

static void legal_x2_evict_comp_waits_in_split(void) {
  evict_comp_after_reuse(2);
  expect("legal two-slice Comp of an Evict reaches the cluster after its htid serves a later request of the line", 0);
}

static void bad_one_slice_evict_comp_after_reuse(void) {
  evict_comp_after_reuse(1);
  expect("error: one-slice Comp of an Evict after a later request of the line skipped the evicting sharer", 1);
}

/*
 * Clusters 1 and 2 share 0x3240 (slice 0), cluster 1 evicts it on htid 6, and cluster 5's ReadUnique on htid 7
 * snoops only cluster 2. The Evict's Comp reaches cluster 1 before the CompAck (order 0), after it (order 1),
 * or a RetryAck comes instead and the re-sent Evict is completed later (order 2).
 */
static void evict_comp_after_later_read(int slices, int order) {
  uint32_t line = 0x3240 >> 6;
  start_slices(slices);
  read_shared_miss(1, 1, 3, 0x3240, 91);
  read_shared_miss(2, 1, 4, 0x3240, 91);
  eh_ref_req(1, EV, 2, 0x3240, 1, 0, 0);
  tick();
  eh_ref_req(5, RU, 6, 0x3240, 1, 0, 0);
  tick();

  eh_ref_snp(2, S_INV, 7, line, 5, 6);
  tick();
  mem_read(7, 0x3240, 91, -1);
  eh_ref_rsp_up(2, U_INV_ACK, 7, 1, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(5, D_INV_ACK, 6, 7, 0, 0);
  if (order == 0) eh_ref_rsp_dn(1, D_COMP, 2, 6, 0, I);
  tick();
  comp_data(5, 6, 7, UC, 1, 91, -1);
  eh_ref_rsp_up(5, U_COMP_ACK, 7, 0, 0, 0, 0);
  tick();

  if (order == 1) eh_ref_rsp_dn(1, D_COMP, 2, 6, 0, I);
  if (order == 2) {
    eh_ref_rsp_dn(1, D_RETRY, 2, 0, 0, 0);
    tick();
    eh_ref_rsp_dn(1, D_PCRD, 0, 0, 0, 0);
    tick();
    eh_ref_req(1, EV, 2, 0x3240, 0, 0, 0);
    tick();
    eh_ref_rsp_dn(1, D_COMP, 2, 6, 0, I);
  }
  tick();
}

static void legal_x2_evict_comp_after_later_lookup(void) {
  evict_comp_after_later_read(2, 0);
  expect("legal two-slice Comp of an Evict reaches the cluster after a later ReadUnique of the line snooped the "
         "other sharers",
         0);
}

static void legal_x2_evict_comp_after_later_close(void) {
  evict_comp_after_later_read(2, 1);
  expect("legal two-slice Comp of an Evict reaches the cluster after a later ReadUnique of the line has closed", 0);
}

static void bad_x2_evict_retried_after_left_out(void) {
  evict_comp_after_later_read(2, 2);
  expect("error: two-slice ReadUnique leaves out a sharer whose Evict is then retried", 1);
}

static void bad_one_slice_evict_comp_after_later_lookup(void) {
  evict_comp_after_later_read(1, 0);
  expect("error: one-slice Comp of an Evict after a later ReadUnique of the line skipped the evicting sharer", 1);
}

/* cluster 1 owns 0x3280 clean and evicts it, and cluster 4's ReadShared reads memory before the Comp arrives */
static void legal_x2_owner_evict_comp_after_later_read(void) {
  start_x2();
  read_unique_miss(1, 1, 3, 0x3280, 92);
  eh_ref_req(1, EV, 2, 0x3280, 1, 0, 0);
  tick();
  eh_ref_req(4, RS, 3, 0x3280, 1, 0, 0);
  tick();
  mem_read(8, 0x3280, 92, -1);
  comp_data(4, 3, 8, SC, 0, 92, -1);
  eh_ref_rsp_up(4, U_COMP_ACK, 8, 0, 0, 0, 0);
  tick();
  eh_ref_rsp_dn(1, D_COMP, 2, 6, 0, I);
  tick();
  expect("legal two-slice ReadShared served from memory while the clean owner's Evict waits for its Comp", 0);
}

/*
 * Cluster 3 owns 0x32c0 (slice 0) clean and evicts it on htid 9. Htid 9 then serves cluster 2's ReadShared of
 * the line, whose memory read starts before the Evict's Comp leaves the split and whose CompData follows it.
 * Without the ReadShared the read can only be the Evict's own.
 */
static void evict_comp_inside_later_read(int reader) {
  uint32_t w[4];
  int b;
  start_x2();
  read_unique_miss(3, 1, 3, 0x32c0, 93);
  eh_ref_req(3, EV, 3, 0x32c0, 1, 0, 0);
  tick();
  if (reader) eh_ref_req(2, RS, 5, 0x32c0, 1, 0, 0);
  tick();
  eh_ref_mem_ar(9, 0x32c0, 3, 4, 1);
  tick();
  eh_ref_rsp_dn(3, D_COMP, 3, 9, 0, I);
  tick();
  for (b = 0; b < 4; b++) {
    pattern(93, b, w);
    eh_ref_mem_r(9, w, 0, b == 3, 0);
    tick();
  }
  if (!reader) return;
  comp_data(2, 5, 9, SC, 0, 93, -1);
  eh_ref_rsp_up(2, U_COMP_ACK, 9, 0, 0, 0, 0);
  tick();
}

static void legal_x2_evict_comp_inside_later_read(void) {
  evict_comp_inside_later_read(1);
  expect("legal two-slice Comp of an Evict reaches the cluster between the memory read and the CompData of a later "
         "ReadShared on its htid",
         0);
}

static void bad_x2_evict_reads_memory(void) {
  evict_comp_inside_later_read(0);
  expect("error: two-slice Evict reads memory on its own htid", 1);
}

static void bad_one_slice_atomic_data_after_reuse(void) {
  atomic_data_after_reuse(1, 0, 0, 1);
  expect("error: one-slice htid reused before its AtomicData was sent", 1);
}

/* I/O read of 0xd400, whose dirty owner 2 sends two beats of its SnpRespData and stops */
static void fence_snoop_data_cut(unsigned write_poison) {
  uint32_t w[4];
  int b;
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xd400, 130);
  eh_ref_io_ar(0, 3, 0xd400, 3, 4, 1);
  tick();
  eh_ref_snp(2, S_SHARED, 14, 0xd400 >> 6, 8, 3);
  tick();
  data_up_beats(2, UD_SNP_DATA, 14, 0, 1, 1, 0, 131, 2);
  hang(2);
  mem_write_mask(14, 0xd400, 131, write_poison);
  memset(w, 0, sizeof w);
  for (b = 0; b < 4; b++) {
    eh_ref_io_r(0, 3, w, (write_poison >> b) & 1 ? 2 : 0, b == 3);
    tick();
  }
}

static void legal_fence_snoop_data_cut(void) {
  fence_snoop_data_cut(0xf);
  expect("legal SnpRespData cut after two beats, the line written and read poisoned whole", 0);
}

static void bad_fence_snoop_data_cut_kept(void) {
  fence_snoop_data_cut(0xc);
  expect("error: SnpRespData cut after two beats, the received beats written clean", 1);
}

/* SnpFwdUnique of 0xd800 answered SnpResp first and two FwdData beats before the owner stops */
static void fence_forward_unique_cut(int write_first, unsigned write_seed) {
  start(8, 2);
  read_unique_miss(2, 1, 4, 0xd800, 132);
  eh_ref_req(3, RU, 6, 0xd800, 1, 0, 0);
  tick();
  eh_ref_snp(2, S_FWD_UNIQUE, 15, 0xd800 >> 6, 3, 6);
  tick();
  eh_ref_rsp_up(2, U_SNP_RESP, 15, 1, 1, 1, 0);
  tick();
  data_up_beats(2, UD_FWD, 15, UDIRTY, 0, 0, 0, 133, 2);
  hang(2);
  if (write_first) mem_write_mask(15, 0xd800, write_seed, 0xc);
  comp_data_mask(3, 6, 15, UDIRTY, 0, 133, 0xc);
  if (!write_first) mem_write_mask(15, 0xd800, write_seed, 0xc);
  eh_ref_rsp_up(3, U_COMP_ACK, 15, 0, 0, 0, 0);
  tick();
}

static void legal_fence_forward_unique_cut_written_after_grant(void) {
  fence_forward_unique_cut(0, 133);
  expect("legal SnpFwdUnique cut after SnpResp and two beats, memory written after the CompData", 0);
}

static void legal_fence_forward_unique_cut_written_before_grant(void) {
  fence_forward_unique_cut(1, 133);
  expect("legal SnpFwdUnique cut after SnpResp and two beats, memory written before the CompData", 0);
}

static void bad_fence_forward_unique_cut_written_stale(void) {
  fence_forward_unique_cut(0, 134);
  expect("error: SnpFwdUnique cut after two beats, memory written after the CompData with other data", 1);
}

int main(void) {
  legal_read_shared();
  legal_fence_compdata_after_hang();
  bad_fence_compdata_after_hang_clean();
  legal_read_unique_sharers();
  legal_invacks_after_data();
  legal_forward_and_writeback();
  legal_forward_unique_resp_first();
  legal_clean_unique();
  legal_retry();
  legal_poison();
  legal_atomic();
  legal_io();
  legal_clean_unique_comp_first();
  legal_clean_unique_answers_before_comp();
  legal_io_read_owned_then_read_unique();
  legal_io_write_owned();
  legal_io_write_before_snoop();
  legal_io_write_after_evict_lookup();
  legal_io_fixed_unaligned_clean_owner();
  legal_io_partial_keeps_poison();
  legal_io_partial_clean_owner_same_tracker();
  legal_io_partial_after_victim();
  legal_io_line_written_before_next_line();
  bad_io_partial_poisons_written_bytes();
  bad_io_partial_clears_poison();
  legal_victim_names_cluster_zero();
  legal_victim_then_retry();
  legal_victim_answered_then_retry();
  legal_io_read_then_cluster_on_htid();
  legal_io_read_writeback_beside_empty_write();
  legal_txn_reused_with_compack();
  legal_forward_relayed_before_snp_resp();
  legal_forward_unique_relayed_first();
  legal_broadcast_dirty_recovered();
  legal_broadcast_clean_unique();
  legal_fence_sharer();
  legal_fence_forward_cut();
  legal_fence_lost_lines();
  legal_fence_err_broadcast();
  legal_fence_requester_without_compack();
  legal_fence_evict_after_hang();
  legal_fence_read_data_after_loss();
  legal_fence_evict_open_forward_poisoned();
  legal_fence_snoop_data_cut();
  legal_fence_forward_unique_cut_written_after_grant();
  legal_fence_forward_unique_cut_written_before_grant();

  bad_ack_count();
  bad_missed_sharer();
  bad_stale_data();
  bad_forward_data();
  bad_missing_completion();
  bad_duplicate_completion();
  bad_early_relay();
  bad_memory_write();
  bad_stale_writeback_written();
  bad_credit();
  bad_retry_never_granted();
  bad_poison_lost();
  bad_snoop_kind();
  bad_early_reuse();
  bad_atomic_value();
  bad_io_read();
  bad_io_write_lost();
  bad_io_fixed_lane_below_start();
  bad_io_partial_clean_owner_other_tracker();
  bad_io_line_written_before_its_data();
  bad_clean_unique_sharer_missed();
  bad_io_read_owner_missed();
  bad_victim_snp_inv_owner();
  bad_io_write_snoop_never_sent();
  bad_completion_on_other_htid();
  bad_io_read_cut_short();
  bad_txn_reused_early();
  bad_forward_relayed_early();
  bad_forward_dirty_not_written();
  bad_broadcast_without_err();
  bad_broadcast_missed_cluster();
  bad_clean_unique_err_comp();
  bad_lost_line_clean();
  bad_fence_err_clean();
  bad_fence_evict_after_hang_stale();
  bad_fence_snoop_data_cut_kept();
  bad_fence_forward_unique_cut_written_stale();

  legal_x2_both_slices();
  legal_x2_retry_per_slice();
  legal_x2_err_set_per_slice();
  legal_x2_fence_both_slices();
  bad_x2_wrong_slice();
  bad_x2_memory_id_slice();
  bad_x2_retry_wrong_slice();
  bad_x2_grant_other_slice();
  bad_x2_resend_other_slice_credit();
  bad_x2_err_set_other_slice();
  bad_x2_fence_one_slice();
  legal_x2_atomic_data_waits_in_split();
  legal_x2_misaligned_atomic_waits_in_split();
  bad_x2_atomic_data_overtaken();
  bad_x2_atomic_data_waits_wrong_value();
  bad_x2_atomic_data_never_arrives();
  bad_one_slice_atomic_data_after_reuse();
  legal_x2_evict_comp_waits_in_split();
  bad_one_slice_evict_comp_after_reuse();
  legal_x2_evict_comp_after_later_lookup();
  legal_x2_evict_comp_after_later_close();
  legal_x2_owner_evict_comp_after_later_read();
  legal_x2_evict_comp_inside_later_read();
  bad_x2_evict_retried_after_left_out();
  bad_one_slice_evict_comp_after_later_lookup();
  bad_x2_evict_reads_memory();

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
