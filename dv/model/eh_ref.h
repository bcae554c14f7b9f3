#ifndef EH_REF_H
#define EH_REF_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* SETUP */
void eh_ref_init(int num_clusters, int num_io_ports);
/* two-slice build: 64 htids with the slice on top, memory IDs {slice, tracker}, credits and sets per slice */
void eh_ref_set_slices(int num_slices);
void eh_ref_reset(void);
void eh_ref_cycle(int cycle);
int eh_ref_end(void);

/* ERROR QUEUE */
int eh_ref_error_count(void);
int eh_ref_pending_errors(void);
const char *eh_ref_next_error(void);
void eh_ref_set_verbose(int level);

/*
 * Every call below reports one message or one AXI beat in the cycle given to
 * eh_ref_cycle and returns the number of errors it found. Within a cycle the
 * messages into the home must be reported before the messages out of it,
 * because an input can cause an output in the same cycle but never the reverse.
 * A cluster's RSP up and DAT up go before its REQ, because a cluster may reuse
 * a txn_id in the cycle it sends the CompAck that ends the old request.
 * Data beats are 128 bits, word 0 holding bits 31:0.
 */

/* CLUSTER LINKS */
int eh_ref_req(int cluster, int opcode, int txn_id, uint32_t addr, int allow_retry, int atomic_op,
               int atomic_size);
int eh_ref_snp(int cluster, int opcode, int htid, uint32_t line, int req_agent, int req_txn);
int eh_ref_rsp_up(int cluster, int opcode, int htid, int held, int dirty, int fwd, int shared);
int eh_ref_rsp_dn(int cluster, int opcode, int txn_id, int htid, int ack_count, int state);
int eh_ref_dat_up(int cluster, int opcode, int htid, int beat, int state, int dirty, int shared,
                  int still_valid, int poison, const uint32_t *data);
int eh_ref_dat_dn(int cluster, int opcode, int txn_id, int htid, int beat, int state, int ack_count,
                  int err, int poison, const uint32_t *data);

/* FAR ATOMICS: new value of the operand bytes, size 0 for 32 bit and 1 for 64 */
uint64_t eh_ref_atomic(int op, int size, uint64_t old, uint64_t operand, uint64_t swap);

/* I/O BURSTS THAT BREAK AN AXI4 RULE */
int eh_ref_axi_illegal(uint32_t addr, int len, int size, int burst);

/*
 * FENCING AND ERR WAYS, reported by the testbench: a cluster stopped (the home fences it in time), a fenced
 * cluster was re-admitted, an uncorrectable error may have made a way of a set ERR (given by the set, or by a
 * line of it on either build), software cleared the ERR ways. A hang fences the cluster in every slice, and a
 * re-admission is the joint one of all slices.
 */
void eh_ref_hang(int cluster);
void eh_ref_readmit(int cluster);
void eh_ref_err_set(int set);
void eh_ref_err_line(uint32_t line);
void eh_ref_err_clear(void);

/*
 * GOLDEN MEMORY QUERIES. A line whose Evict was open when its cluster hung may be written poisoned, until the
 * golden memory settles it or the Evict's Comp leaves the home. The cycle an owner's SnpRespData began while a
 * partial I/O write of the line waited, or -1, tells the golden memory that the write was merged over it.
 */
int eh_ref_evict_hang(uint32_t line);
void eh_ref_evict_hang_settle(uint32_t line);
int eh_ref_owner_return(uint32_t line);

/* MEMORY PORT */
int eh_ref_mem_ar(int id, uint32_t addr, int len, int size, int burst);
int eh_ref_mem_r(int id, const uint32_t *data, int resp, int last, int user);
int eh_ref_mem_aw(int id, uint32_t addr, int len, int size, int burst);
int eh_ref_mem_w(const uint32_t *data, int strb, int last, int user);
int eh_ref_mem_b(int id, int resp);

/* I/O PORTS */
int eh_ref_io_aw(int port, int id, uint32_t addr, int len, int size, int burst);
int eh_ref_io_w(int port, const uint32_t *data, int strb, int last);
int eh_ref_io_b(int port, int id, int resp);
int eh_ref_io_ar(int port, int id, uint32_t addr, int len, int size, int burst);
int eh_ref_io_r(int port, int id, const uint32_t *data, int resp, int last);

#ifdef __cplusplus
}
#endif

#endif
