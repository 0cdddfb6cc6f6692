/* =============================================================================
 * nr_refmodel.c
 * RC transport reference model for both engines
 * ============================================================================= */

/* Written from the interface specification alone. It keeps each engine's
 * QPs, CQs, memory keys and tracked host memory, executes every posted work
 * request at message level, and predicts the CQEs and the final memory.
 * RC delivers every message once and in order, so link loss never changes
 * the prediction. Only a dead link, declared by the test, does. */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "nr_refmodel.h"

#define ENGINES        2
#define NUM_QPS        65536
#define NUM_CQS        1024
#define NUM_KEYS       4096
#define PAGE_BYTES     4096
#define PAGE_HASH      4096
#define MAX_SGE        16
#define MAX_REGIONS    65536
#define MESSAGE_BYTES  512
#define MAX_FAULTS     16

/* -----------------------------------------------------------------------------
 * Encodings
 * ----------------------------------------------------------------------------- */

enum { QPS_RESET = 0, QPS_INIT = 1, QPS_RTR = 2, QPS_RTS = 3, QPS_SQD = 4, QPS_SQE = 5,
       QPS_ERR = 6 };

enum { WQE_SEND = 0, WQE_SEND_IMM = 1, WQE_WRITE = 2, WQE_WRITE_IMM = 3, WQE_READ = 4,
       WQE_CMP_SWAP = 5, WQE_FETCH_ADD = 6 };

enum { WC_SUCCESS = 0, WC_LOC_LEN_ERR = 1, WC_LOC_QP_OP_ERR = 2, WC_LOC_PROT_ERR = 4,
       WC_WR_FLUSH_ERR = 5, WC_REM_INV_REQ_ERR = 9, WC_REM_ACCESS_ERR = 10,
       WC_REM_OP_ERR = 11, WC_RETRY_EXC_ERR = 12, WC_RNR_RETRY_EXC_ERR = 13 };

enum { WC_OP_SEND = 0, WC_OP_RDMA_WRITE = 1, WC_OP_RDMA_READ = 2, WC_OP_COMP_SWAP = 3,
       WC_OP_FETCH_ADD = 4, WC_OP_RECV = 128, WC_OP_RECV_RDMA_IMM = 129 };

enum { ACC_LOCAL_WRITE = 1, ACC_REMOTE_WRITE = 2, ACC_REMOTE_READ = 4, ACC_REMOTE_ATOMIC = 8 };

enum { ATTR_STATE = 1 << 0, ATTR_ACCESS_FLAGS = 1 << 3, ATTR_RETRY_CNT = 1 << 10,
       ATTR_RNR_RETRY = 1 << 11, ATTR_MAX_QP_RD_ATOMIC = 1 << 13,
       ATTR_MAX_DEST_RD_ATOMIC = 1 << 17, ATTR_DEST_QPN = 1 << 20 };

enum { EV_QP_ERROR = 1 };

#define WQE_FLAG_SIGNALED  1
#define WQE_FLAG_SOLICITED 2
#define CQE_FLAG_IMM      1

/* Outcome of executing one send WR */
enum { EXEC_DONE, EXEC_WAIT, EXEC_FAIL };

/* -----------------------------------------------------------------------------
 * State
 * ----------------------------------------------------------------------------- */

typedef struct {
  uint64_t addr;
  uint32_t length;
  uint32_t key;
} sge_t;

typedef struct {
  int      wqe_index;
  int      opcode;
  int      flags;
  uint32_t imm;
  uint64_t wr_id;
  uint64_t raddr;
  uint32_t rkey;
  uint64_t swap_add;
  uint64_t compare;
  int      num_sge;
  sge_t    sge[MAX_SGE];
} wr_t;

typedef struct {
  int   used;
  int   qpn;
  int   pd;
  int   scq;
  int   rcq;
  int   sig_all;
  int   state;
  int   dest_qpn;
  int   retry;
  int   rnr_retry;
  int   access;
  int   max_rd;
  int   max_dest_rd;
  int   aborted;
  int   abort_failed;
  int   abort_status;
  int   abort_flush_ok;
  uint64_t sq_base;
  int   sq_log_stride;
  int   sq_log_depth;
  int   fail_index;
  int   fail_status;
  int   fail_peer;
  int   flush_index;
  wr_t *sq;
  int   sq_count;
  int   sq_size;
  int   sq_next;
  wr_t *rq;
  int   rq_count;
  int   rq_size;
  int   rq_next;
} qp_t;

typedef struct {
  int      valid;
  uint32_t key;
  int      pd;
  int      access;
  int      page_size;
  uint64_t base_va;
  uint64_t length;
  uint64_t *pages;
  int      num_pages;
  uint64_t table_pa;
  uint64_t table_bytes;
} mr_t;

typedef struct {
  int      engine;
  int      cqn;
  uint64_t wr_id;
  uint32_t byte_len;
  uint32_t imm;
  int      qpn;
  int      src_qp;
  int      wqe_index;
  int      opcode;
  int      status;
  int      flags;
  int      receive;
  int      wr_id_any;
  int      seen;
} cqe_t;

typedef struct page {
  uint64_t     number;
  uint8_t      data[PAGE_BYTES];
  uint8_t      any[PAGE_BYTES];
  struct page *next;
} page_t;

typedef struct {
  uint64_t addr;
  uint64_t length;
} region_t;

/* Host address range answered with an error response */
typedef struct {
  uint64_t first;
  uint64_t last;
  int      reads;
  int      writes;
} fault_t;

typedef struct {
  qp_t    *qps[NUM_QPS];
  int      cq_log_size[NUM_CQS];
  int      cq_valid[NUM_CQS];
  mr_t     mrs[NUM_KEYS];
  page_t  *pages[PAGE_HASH];
  region_t regions[MAX_REGIONS];
  int      region_count;
  int      regions_dropped;
  cqe_t   *cqes;
  int      cqe_count;
  int      cqe_size;
  int      event_qpn[NUM_QPS];
  fault_t  faults[MAX_FAULTS];
  int      fault_count;
  int      cq_drop[NUM_CQS];
  int      cq_room[NUM_CQS];
} engine_t;

static engine_t *engines[ENGINES];
static int       link_dead;
static sge_t     pending_sge[MAX_SGE];
static int       pending_sge_count;
static char      message[2 * MESSAGE_BYTES];
static char      pending_text[MESSAGE_BYTES];
static int       next_wr_id_any;

/* -----------------------------------------------------------------------------
 * Host memory
 * ----------------------------------------------------------------------------- */

static page_t *find_page(engine_t *e, uint64_t addr, int create) {
  uint64_t number = addr / PAGE_BYTES;
  page_t **slot = &e->pages[number % PAGE_HASH];
  page_t *p;
  for (p = *slot; p != NULL; p = p->next) {
    if (p->number == number) return p;
  }
  if (!create) return NULL;
  p = (page_t *)calloc(1, sizeof(page_t));
  p->number = number;
  p->next = *slot;
  *slot = p;
  return p;
}

static int mem_get(engine_t *e, uint64_t addr) {
  page_t *p = find_page(e, addr, 0);
  if (p == NULL) return NR_REF_BYTE_UNTRACKED;
  if (p->any[addr % PAGE_BYTES]) return NR_REF_BYTE_ANY;
  return p->data[addr % PAGE_BYTES];
}

static void mem_put(engine_t *e, uint64_t addr, int value) {
  page_t *p = find_page(e, addr, 1);
  if (value < 0) {
    p->any[addr % PAGE_BYTES] = 1;
  } else {
    p->any[addr % PAGE_BYTES] = 0;
    p->data[addr % PAGE_BYTES] = (uint8_t)value;
  }
}

/* -----------------------------------------------------------------------------
 * Memory keys
 * ----------------------------------------------------------------------------- */

static uint64_t page_bytes(int code) {
  if (code == 1) return 2ull << 20;
  if (code == 2) return 1ull << 30;
  return PAGE_BYTES;
}

static mr_t *find_mr(engine_t *e, uint32_t key) {
  mr_t *mr = &e->mrs[(key >> 8) % NUM_KEYS];
  if (!mr->valid || mr->key != key) return NULL;
  return mr;
}

/* -----------------------------------------------------------------------------
 * Host error responses
 * ----------------------------------------------------------------------------- */

static int fault_hit(engine_t *e, uint64_t first, uint64_t length, int write) {
  uint64_t last = first + length - 1;
  int i;
  if (length == 0) return 0;
  for (i = 0; i < e->fault_count; i++) {
    fault_t *f = &e->faults[i];
    if (write ? !f->writes : !f->reads) continue;
    if (first <= f->last && last >= f->first) return 1;
  }
  return 0;
}

/* A translation reads the key's page table, so a read error on the table
 * fails the translation like a failed key check. The model takes every
 * translation as a miss. */
static int table_fault(engine_t *e, const mr_t *mr) {
  return mr->table_bytes != 0 && fault_hit(e, mr->table_pa, mr->table_bytes, 0);
}

/* Returns 1 when the key allows the whole range for the PD and rights */
static int key_allows(engine_t *e, uint32_t key, int pd, uint64_t va, uint64_t length,
                      int access) {
  mr_t *mr = find_mr(e, key);
  if (mr == NULL || mr->pd != pd) return 0;
  if (table_fault(e, mr)) return 0;
  if ((mr->access & access) != access) return 0;
  if (va < mr->base_va || va + length > mr->base_va + mr->length) return 0;
  if (va + length < va) return 0;
  return 1;
}

static uint64_t translate(engine_t *e, uint32_t key, uint64_t va) {
  mr_t *mr = find_mr(e, key);
  uint64_t size = page_bytes(mr->page_size);
  uint64_t index = (va - (mr->base_va & ~(size - 1))) / size;
  return mr->pages[index] + (va & (size - 1));
}

/* Returns 1 when a host access to [va, va + length) under key meets a fault */
static int range_faults(engine_t *e, uint32_t key, uint64_t va, uint64_t length, int write) {
  mr_t *mr = find_mr(e, key);
  uint64_t size;
  uint64_t done = 0;
  uint64_t piece;
  if (mr == NULL) return 0;
  size = page_bytes(mr->page_size);
  while (done < length) {
    piece = size - ((va + done) & (size - 1));
    if (piece > length - done) piece = length - done;
    if (fault_hit(e, translate(e, key, va + done), piece, write)) return 1;
    done += piece;
  }
  return 0;
}

static int sges_fault(engine_t *e, const sge_t *sge, int count, int write) {
  int i;
  for (i = 0; i < count; i++) {
    if (range_faults(e, sge[i].key, sge[i].addr, sge[i].length, write)) return 1;
  }
  return 0;
}

/* -----------------------------------------------------------------------------
 * Scatter and gather
 * ----------------------------------------------------------------------------- */

static int sge_total(const sge_t *sge, int count) {
  int total = 0;
  int i;
  for (i = 0; i < count; i++) total += (int)sge[i].length;
  return total;
}

static int sges_allowed(engine_t *e, const sge_t *sge, int count, int pd, int access) {
  int i;
  for (i = 0; i < count; i++) {
    if (sge[i].length == 0) continue;
    if (!key_allows(e, sge[i].key, pd, sge[i].addr, sge[i].length, access)) return 0;
  }
  return 1;
}

static int *gather(engine_t *e, const sge_t *sge, int count, int *length) {
  int total = sge_total(sge, count);
  int *bytes = (int *)malloc(sizeof(int) * (size_t)(total + 1));
  int n = 0;
  int i;
  uint32_t k;
  for (i = 0; i < count; i++) {
    for (k = 0; k < sge[i].length; k++) {
      bytes[n++] = mem_get(e, translate(e, sge[i].key, sge[i].addr + k));
    }
  }
  *length = total;
  return bytes;
}

static void scatter(engine_t *e, const sge_t *sge, int count, const int *bytes, int length) {
  int n = 0;
  int i;
  uint32_t k;
  for (i = 0; i < count && n < length; i++) {
    for (k = 0; k < sge[i].length && n < length; k++) {
      mem_put(e, translate(e, sge[i].key, sge[i].addr + k), bytes[n++]);
    }
  }
}

static void gather_remote(engine_t *e, uint32_t key, uint64_t va, int length, int *bytes) {
  int i;
  for (i = 0; i < length; i++) bytes[i] = mem_get(e, translate(e, key, va + (uint64_t)i));
}

static void scatter_remote(engine_t *e, uint32_t key, uint64_t va, const int *bytes,
                           int length) {
  int i;
  for (i = 0; i < length; i++) mem_put(e, translate(e, key, va + (uint64_t)i), bytes[i]);
}

/* -----------------------------------------------------------------------------
 * Completions
 * ----------------------------------------------------------------------------- */

static void expect_cqe(int engine, int cqn, const wr_t *wr, int qpn, int opcode, int status,
                       int receive, uint32_t byte_len, int src_qp, int imm_valid) {
  engine_t *e = engines[engine];
  cqe_t *c;
  int wr_id_any = next_wr_id_any;
  next_wr_id_any = 0;
  if (e->cq_drop[cqn % NUM_CQS]) return;
  if (e->cq_room[cqn % NUM_CQS] > 0 && --e->cq_room[cqn % NUM_CQS] == 0) {
    e->cq_drop[cqn % NUM_CQS] = 1;
  }
  if (e->cqe_count == e->cqe_size) {
    e->cqe_size = e->cqe_size ? e->cqe_size * 2 : 256;
    e->cqes = (cqe_t *)realloc(e->cqes, sizeof(cqe_t) * (size_t)e->cqe_size);
  }
  c = &e->cqes[e->cqe_count++];
  memset(c, 0, sizeof(*c));
  c->engine = engine;
  c->cqn = cqn;
  c->wr_id = wr->wr_id;
  c->byte_len = byte_len;
  /* The immediate keeps its byte order from WQE bytes 4 to 7 over the wire
   * to CQE bytes 12 to 15, so both hold the same little-endian word. */
  c->imm = wr->imm;
  c->qpn = qpn;
  c->src_qp = src_qp;
  c->wqe_index = wr->wqe_index & 0xffff;
  c->opcode = opcode;
  c->status = status;
  c->flags = imm_valid ? CQE_FLAG_IMM : 0;
  c->receive = receive;
  c->wr_id_any = wr_id_any;
}

static int send_wc_opcode(int opcode) {
  switch (opcode) {
    case WQE_SEND:
    case WQE_SEND_IMM: return WC_OP_SEND;
    case WQE_WRITE:
    case WQE_WRITE_IMM: return WC_OP_RDMA_WRITE;
    case WQE_READ: return WC_OP_RDMA_READ;
    case WQE_CMP_SWAP: return WC_OP_COMP_SWAP;
    default: return WC_OP_FETCH_ADD;
  }
}

static void complete_send(int engine, qp_t *qp, const wr_t *wr, int status, uint32_t byte_len) {
  int signaled = qp->sig_all || (wr->flags & WQE_FLAG_SIGNALED);
  if (status == WC_SUCCESS && !signaled) return;
  expect_cqe(engine, qp->scq, wr, qp->qpn, send_wc_opcode(wr->opcode), status, 0, byte_len, 0,
             0);
}

static void complete_recv(int engine, qp_t *qp, const wr_t *rwr, int status, int opcode,
                          uint32_t byte_len, int src_qp, int imm_valid, uint32_t imm) {
  wr_t copy = *rwr;
  copy.imm = imm;
  expect_cqe(engine, qp->rcq, &copy, qp->qpn, opcode, status, 1, byte_len, src_qp, imm_valid);
}

/* A move to Error flushes every send WR not yet completed and every
 * receive WR, and raises one QP error event. */
static void move_to_error(int engine, qp_t *qp) {
  engine_t *e = engines[engine];
  if (qp->state == QPS_ERR) return;
  qp->state = QPS_ERR;
  e->event_qpn[qp->qpn]++;
}

static void flush(int engine, qp_t *qp) {
  while (qp->sq_next < qp->sq_count) {
    complete_send(engine, qp, &qp->sq[qp->sq_next], WC_WR_FLUSH_ERR, 0);
    qp->sq_next++;
  }
  while (qp->rq_next < qp->rq_count) {
    complete_recv(engine, qp, &qp->rq[qp->rq_next], WC_WR_FLUSH_ERR, WC_OP_RECV, 0, 0, 0, 0);
    qp->rq_next++;
  }
}

/* -----------------------------------------------------------------------------
 * Execution
 * ----------------------------------------------------------------------------- */

static int responder_up(qp_t *peer) {
  return peer != NULL && (peer->state == QPS_RTR || peer->state == QPS_RTS ||
                          peer->state == QPS_SQD);
}

/* Requester error: the WR completes with status, the QP moves to Error */
static int fail_requester(int engine, qp_t *qp, const wr_t *wr, int status) {
  complete_send(engine, qp, wr, status, 0);
  qp->sq_next++;
  move_to_error(engine, qp);
  return EXEC_FAIL;
}

/* Responder error: the responder moves to Error, the requester sees a NAK */
static int fail_both(int engine, qp_t *qp, const wr_t *wr, int status, qp_t *peer) {
  move_to_error(1 - engine, peer);
  return fail_requester(engine, qp, wr, status);
}

static void mark_wr(int engine, const wr_t *wr);
static void mark_any(engine_t *e, const sge_t *sge, int count);

/* WRs behind a failed one may have reached the peer before it failed */
static void mark_later(int engine, qp_t *qp) {
  int i;
  for (i = qp->sq_next + 1; i < qp->sq_count; i++) mark_wr(engine, &qp->sq[i]);
}

static int wqe_fault(engine_t *e, const qp_t *qp, const wr_t *wr) {
  uint64_t stride = 64ull << qp->sq_log_stride;
  uint64_t slot = (uint64_t)(wr->wqe_index % (1 << qp->sq_log_depth));
  if (qp->sq_base == 0) return 0;
  return fault_hit(e, qp->sq_base + slot * stride, stride, 0);
}

/* Consumes one receive WR for a Send or a Write with immediate */
static int take_receive(int engine, qp_t *qp, const wr_t *wr, qp_t *peer, wr_t **rwr) {
  *rwr = NULL;
  if (peer->rq_next < peer->rq_count) {
    *rwr = &peer->rq[peer->rq_next];
    return EXEC_DONE;
  }
  if (qp->rnr_retry == 7) return EXEC_WAIT;
  return fail_requester(engine, qp, wr, WC_RNR_RETRY_EXC_ERR);
}

static int execute(int engine, qp_t *qp, wr_t *wr) {
  engine_t *local = engines[engine];
  engine_t *remote = engines[1 - engine];
  qp_t *peer = remote->qps[qp->dest_qpn & (NUM_QPS - 1)];
  int length = sge_total(wr->sge, wr->num_sge);
  int status;
  int *bytes;
  int n;
  wr_t *rwr;
  uint64_t original;
  uint64_t result;
  int i;

  if (link_dead || !responder_up(peer) || peer->dest_qpn != qp->qpn) {
    return fail_requester(engine, qp, wr, WC_RETRY_EXC_ERR);
  }

  /* An outcome the test declared from the specification's error table */
  if (qp->fail_index >= 0 && (wr->wqe_index & 0xffff) == qp->fail_index) {
    qp->fail_index = -1;
    mark_later(engine, qp);
    mark_wr(engine, wr);
    if (qp->fail_peer) return fail_both(engine, qp, wr, qp->fail_status, peer);
    return fail_requester(engine, qp, wr, qp->fail_status);
  }

  /* A WR never answered in full ahead of one that a fatal NAK ends */
  if (qp->flush_index >= 0 && (wr->wqe_index & 0xffff) == qp->flush_index) {
    qp->flush_index = -1;
    mark_wr(engine, wr);
    complete_send(engine, qp, wr, WC_WR_FLUSH_ERR, 0);
    qp->sq_next++;
    return EXEC_DONE;
  }

  /* The WQE itself cannot be read, so its wr_id is unknown to the engine */
  if (wqe_fault(local, qp, wr)) {
    next_wr_id_any = 1;
    return fail_requester(engine, qp, wr, WC_LOC_QP_OP_ERR);
  }

  switch (wr->opcode) {
    case WQE_SEND:
    case WQE_SEND_IMM:
    case WQE_WRITE:
    case WQE_WRITE_IMM:
      if (!sges_allowed(local, wr->sge, wr->num_sge, qp->pd, 0)) {
        return fail_requester(engine, qp, wr, WC_LOC_PROT_ERR);
      }
      if (sges_fault(local, wr->sge, wr->num_sge, 0)) {
        mark_wr(engine, wr);
        if (wr->opcode != WQE_WRITE && peer->rq_next < peer->rq_count) {
          mark_any(remote, peer->rq[peer->rq_next].sge, peer->rq[peer->rq_next].num_sge);
        }
        return fail_requester(engine, qp, wr, WC_LOC_PROT_ERR);
      }
      if (wr->opcode == WQE_WRITE || wr->opcode == WQE_WRITE_IMM) {
        if (!(peer->access & ACC_REMOTE_WRITE) ||
            (length > 0 && !key_allows(remote, wr->rkey, peer->pd, wr->raddr, (uint64_t)length,
                                       ACC_REMOTE_WRITE))) {
          return fail_both(engine, qp, wr, WC_REM_ACCESS_ERR, peer);
        }
      }
      rwr = NULL;
      if (wr->opcode != WQE_WRITE) {
        status = take_receive(engine, qp, wr, peer, &rwr);
        if (status != EXEC_DONE) return status;
      }
      if (wr->opcode == WQE_SEND || wr->opcode == WQE_SEND_IMM) {
        if (sge_total(rwr->sge, rwr->num_sge) < length) {
          /* Packets that fit may have been placed before the overflow */
          mark_any(remote, rwr->sge, rwr->num_sge);
          peer->rq_next++;
          complete_recv(1 - engine, peer, rwr, WC_LOC_LEN_ERR, WC_OP_RECV, 0, qp->qpn, 0, 0);
          return fail_both(engine, qp, wr, WC_REM_INV_REQ_ERR, peer);
        }
        if (!sges_allowed(remote, rwr->sge, rwr->num_sge, peer->pd, ACC_LOCAL_WRITE)) {
          peer->rq_next++;
          complete_recv(1 - engine, peer, rwr, WC_LOC_PROT_ERR, WC_OP_RECV, 0, qp->qpn, 0, 0);
          return fail_both(engine, qp, wr, WC_REM_OP_ERR, peer);
        }
      }
      /* A payload write error on the responder: remote-operational NAK */
      if (((wr->opcode == WQE_WRITE || wr->opcode == WQE_WRITE_IMM) &&
           range_faults(remote, wr->rkey, wr->raddr, (uint64_t)length, 1)) ||
          ((wr->opcode == WQE_SEND || wr->opcode == WQE_SEND_IMM) &&
           sges_fault(remote, rwr->sge, rwr->num_sge, 1))) {
        mark_wr(engine, wr);
        if (rwr != NULL) mark_any(remote, rwr->sge, rwr->num_sge);
        mark_later(engine, qp);
        return fail_both(engine, qp, wr, WC_REM_OP_ERR, peer);
      }
      bytes = gather(local, wr->sge, wr->num_sge, &n);
      if (wr->opcode == WQE_SEND || wr->opcode == WQE_SEND_IMM) {
        scatter(remote, rwr->sge, rwr->num_sge, bytes, n);
      } else {
        scatter_remote(remote, wr->rkey, wr->raddr, bytes, n);
      }
      free(bytes);
      if (rwr != NULL) {
        peer->rq_next++;
        complete_recv(1 - engine, peer, rwr, WC_SUCCESS,
                      wr->opcode == WQE_WRITE_IMM ? WC_OP_RECV_RDMA_IMM : WC_OP_RECV,
                      (uint32_t)length, qp->qpn, wr->opcode != WQE_SEND, wr->imm);
      }
      complete_send(engine, qp, wr, WC_SUCCESS, 0);
      break;

    case WQE_READ:
      if (!sges_allowed(local, wr->sge, wr->num_sge, qp->pd, ACC_LOCAL_WRITE)) {
        return fail_requester(engine, qp, wr, WC_LOC_PROT_ERR);
      }
      if (!(peer->access & ACC_REMOTE_READ) ||
          (length > 0 && !key_allows(remote, wr->rkey, peer->pd, wr->raddr, (uint64_t)length,
                                     ACC_REMOTE_READ))) {
        return fail_both(engine, qp, wr, WC_REM_ACCESS_ERR, peer);
      }
      /* A read error on the responder ends the Read with a remote-operational
       * NAK after the responses already sent */
      if (range_faults(remote, wr->rkey, wr->raddr, (uint64_t)length, 0)) {
        mark_any(local, wr->sge, wr->num_sge);
        mark_later(engine, qp);
        return fail_both(engine, qp, wr, WC_REM_OP_ERR, peer);
      }
      bytes = (int *)malloc(sizeof(int) * (size_t)(length + 1));
      gather_remote(remote, wr->rkey, wr->raddr, length, bytes);
      scatter(local, wr->sge, wr->num_sge, bytes, length);
      free(bytes);
      complete_send(engine, qp, wr, WC_SUCCESS, (uint32_t)length);
      break;

    default:
      if (wr->num_sge < 1 || wr->sge[0].length < 8 ||
          !sges_allowed(local, wr->sge, 1, qp->pd, ACC_LOCAL_WRITE)) {
        return fail_requester(engine, qp, wr, WC_LOC_PROT_ERR);
      }
      if (!(peer->access & ACC_REMOTE_ATOMIC) || (wr->raddr & 7) != 0) {
        return fail_both(engine, qp, wr, WC_REM_INV_REQ_ERR, peer);
      }
      if (!key_allows(remote, wr->rkey, peer->pd, wr->raddr, 8, ACC_REMOTE_ATOMIC)) {
        return fail_both(engine, qp, wr, WC_REM_ACCESS_ERR, peer);
      }
      /* A host error response on the atomic ends it with a remote-operational
       * NAK. The host may have applied it when only the read data failed. */
      if (range_faults(remote, wr->rkey, wr->raddr, 8, 0) ||
          range_faults(remote, wr->rkey, wr->raddr, 8, 1)) {
        mark_wr(engine, wr);
        mark_later(engine, qp);
        return fail_both(engine, qp, wr, WC_REM_OP_ERR, peer);
      }
      bytes = (int *)malloc(sizeof(int) * 8);
      gather_remote(remote, wr->rkey, wr->raddr, 8, bytes);
      original = 0;
      for (i = 0; i < 8; i++) {
        if (bytes[i] < 0) {
          snprintf(message, sizeof(message), "model: atomic target %llx untracked",
                   (unsigned long long)wr->raddr);
        }
        original |= (uint64_t)(bytes[i] & 0xff) << (8 * i);
      }
      if (wr->opcode == WQE_CMP_SWAP) {
        result = original == wr->compare ? wr->swap_add : original;
      } else {
        result = original + wr->swap_add;
      }
      for (i = 0; i < 8; i++) bytes[i] = (int)((result >> (8 * i)) & 0xff);
      scatter_remote(remote, wr->rkey, wr->raddr, bytes, 8);
      for (i = 0; i < 8; i++) bytes[i] = (int)((original >> (8 * i)) & 0xff);
      scatter(local, wr->sge, 1, bytes, 8);
      free(bytes);
      complete_send(engine, qp, wr, WC_SUCCESS, 8);
      break;
  }
  qp->sq_next++;
  return EXEC_DONE;
}

/* Runs every QP until no WR can make progress. A WR waits while its QP is
 * short of RTS or its Send waits for a receive under endless RNR retry. */
static int run_qp(int engine, qp_t *qp) {
  int progress = 0;
  int outcome;
  if (qp->aborted) return 0;
  if (qp->state == QPS_ERR) {
    if (qp->sq_next < qp->sq_count || qp->rq_next < qp->rq_count) progress = 1;
    flush(engine, qp);
    return progress;
  }
  while (qp->state == QPS_RTS && qp->sq_next < qp->sq_count) {
    outcome = execute(engine, qp, &qp->sq[qp->sq_next]);
    if (outcome == EXEC_WAIT) break;
    progress = 1;
    if (outcome == EXEC_FAIL) {
      flush(engine, qp);
      break;
    }
  }
  return progress;
}

/* -----------------------------------------------------------------------------
 * DPI: setup
 * ----------------------------------------------------------------------------- */

static void free_engine(engine_t *e) {
  int i;
  page_t *p;
  page_t *next;
  if (e == NULL) return;
  for (i = 0; i < NUM_QPS; i++) {
    if (e->qps[i] != NULL) {
      free(e->qps[i]->sq);
      free(e->qps[i]->rq);
      free(e->qps[i]);
    }
  }
  for (i = 0; i < NUM_KEYS; i++) free(e->mrs[i].pages);
  for (i = 0; i < PAGE_HASH; i++) {
    for (p = e->pages[i]; p != NULL; p = next) {
      next = p->next;
      free(p);
    }
  }
  free(e->cqes);
  free(e);
}

void nr_ref_init(void) {
  int i;
  for (i = 0; i < ENGINES; i++) {
    free_engine(engines[i]);
    engines[i] = (engine_t *)calloc(1, sizeof(engine_t));
  }
  link_dead = 0;
  pending_sge_count = 0;
  message[0] = 0;
}

void nr_ref_mem_set(int engine, long long addr, int value) {
  mem_put(engines[engine], (uint64_t)addr, value & 0xff);
}

int nr_ref_mem_get(int engine, long long addr) { return mem_get(engines[engine], (uint64_t)addr); }

void nr_ref_region(int engine, long long addr, long long length) {
  engine_t *e = engines[engine];
  if (e->region_count == MAX_REGIONS) {
    e->regions_dropped++;
    return;
  }
  e->regions[e->region_count].addr = (uint64_t)addr;
  e->regions[e->region_count].length = (uint64_t)length;
  e->region_count++;
}

int nr_ref_region_count(int engine) { return engines[engine]->region_count; }

int nr_ref_regions_dropped(int engine) { return engines[engine]->regions_dropped; }

void nr_ref_region_get(int engine, int index, long long *addr, long long *length) {
  *addr = (long long)engines[engine]->regions[index].addr;
  *length = (long long)engines[engine]->regions[index].length;
}

void nr_ref_create_cq(int engine, int cqn, int log_size) {
  engines[engine]->cq_valid[cqn % NUM_CQS] = 1;
  engines[engine]->cq_log_size[cqn % NUM_CQS] = log_size;
}

void nr_ref_create_qp(int engine, int qpn, int pd, int scq, int rcq, int sig_all) {
  qp_t *qp = (qp_t *)calloc(1, sizeof(qp_t));
  qp->used = 1;
  qp->qpn = qpn & (NUM_QPS - 1);
  qp->pd = pd;
  qp->scq = scq;
  qp->rcq = rcq;
  qp->sig_all = sig_all;
  qp->state = QPS_RESET;
  qp->dest_qpn = -1;
  qp->fail_index = -1;
  qp->flush_index = -1;
  engines[engine]->qps[qp->qpn] = qp;
}

void nr_ref_modify_qp(int engine, int qpn, int mask, int state, int dest_qpn, int retry,
                      int rnr_retry, int access, int max_rd, int max_dest_rd) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  if (qp == NULL) return;
  if (mask & ATTR_DEST_QPN) qp->dest_qpn = dest_qpn;
  if (mask & ATTR_RETRY_CNT) qp->retry = retry;
  if (mask & ATTR_RNR_RETRY) qp->rnr_retry = rnr_retry;
  if (mask & ATTR_ACCESS_FLAGS) qp->access = access;
  if (mask & ATTR_MAX_QP_RD_ATOMIC) qp->max_rd = max_rd;
  if (mask & ATTR_MAX_DEST_RD_ATOMIC) qp->max_dest_rd = max_dest_rd;
  if (mask & ATTR_STATE) {
    if (state == QPS_ERR) {
      move_to_error(engine, qp);
    } else if (state == QPS_RESET) {
      qp->state = QPS_RESET;
      qp->sq_next = qp->sq_count;
      qp->rq_next = qp->rq_count;
    } else {
      qp->state = state;
    }
  }
}

void nr_ref_destroy_qp(int engine, int qpn) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  if (qp == NULL) return;
  free(qp->sq);
  free(qp->rq);
  free(qp);
  engines[engine]->qps[qpn & (NUM_QPS - 1)] = NULL;
}

void nr_ref_reg_mr(int engine, int key, int pd, int access, int page_size, long long base_va,
                   long long length) {
  mr_t *mr = &engines[engine]->mrs[((uint32_t)key >> 8) % NUM_KEYS];
  uint64_t size = page_bytes(page_size);
  uint64_t first = (uint64_t)base_va & ~(size - 1);
  uint64_t last = ((uint64_t)base_va + (uint64_t)length + size - 1) & ~(size - 1);
  free(mr->pages);
  memset(mr, 0, sizeof(*mr));
  mr->valid = 1;
  mr->key = (uint32_t)key;
  mr->pd = pd;
  mr->access = access;
  mr->page_size = page_size;
  mr->base_va = (uint64_t)base_va;
  mr->length = (uint64_t)length;
  mr->num_pages = (int)((last - first) / size);
  mr->pages = (uint64_t *)calloc((size_t)mr->num_pages + 1, sizeof(uint64_t));
}

void nr_ref_mr_page(int engine, int key, int index, long long pa) {
  mr_t *mr = find_mr(engines[engine], (uint32_t)key);
  if (mr == NULL || index < 0 || index >= mr->num_pages) return;
  mr->pages[index] = (uint64_t)pa;
}

void nr_ref_dereg_mr(int engine, int key) {
  mr_t *mr = find_mr(engines[engine], (uint32_t)key);
  if (mr != NULL) mr->valid = 0;
}

/* -----------------------------------------------------------------------------
 * DPI: work requests
 * ----------------------------------------------------------------------------- */

void nr_ref_sge(int engine, long long addr, int length, int key) {
  (void)engine;
  if (pending_sge_count == MAX_SGE) return;
  pending_sge[pending_sge_count].addr = (uint64_t)addr;
  pending_sge[pending_sge_count].length = (uint32_t)length;
  pending_sge[pending_sge_count].key = (uint32_t)key;
  pending_sge_count++;
}

static wr_t *append(wr_t **queue, int *count, int *size) {
  if (*count == *size) {
    *size = *size ? *size * 2 : 64;
    *queue = (wr_t *)realloc(*queue, sizeof(wr_t) * (size_t)*size);
  }
  memset(&(*queue)[*count], 0, sizeof(wr_t));
  return &(*queue)[(*count)++];
}

void nr_ref_post_send(int engine, int qpn, int wqe_index, int opcode, int flags, int imm,
                      long long wr_id, long long raddr, int rkey, long long swap_add,
                      long long compare) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  wr_t *wr;
  if (qp == NULL) return;
  wr = append(&qp->sq, &qp->sq_count, &qp->sq_size);
  wr->wqe_index = wqe_index;
  wr->opcode = opcode;
  wr->flags = flags;
  wr->imm = (uint32_t)imm;
  wr->wr_id = (uint64_t)wr_id;
  wr->raddr = (uint64_t)raddr;
  wr->rkey = (uint32_t)rkey;
  wr->swap_add = (uint64_t)swap_add;
  wr->compare = (uint64_t)compare;
  wr->num_sge = pending_sge_count;
  memcpy(wr->sge, pending_sge, sizeof(sge_t) * (size_t)pending_sge_count);
  pending_sge_count = 0;
  if (qp->aborted) mark_wr(engine, wr);
}

void nr_ref_post_recv(int engine, int qpn, int wqe_index, long long wr_id) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  wr_t *wr;
  if (qp == NULL) return;
  wr = append(&qp->rq, &qp->rq_count, &qp->rq_size);
  wr->wqe_index = wqe_index;
  wr->wr_id = (uint64_t)wr_id;
  wr->num_sge = pending_sge_count;
  memcpy(wr->sge, pending_sge, sizeof(sge_t) * (size_t)pending_sge_count);
  pending_sge_count = 0;
}

void nr_ref_link_dead(int dead) { link_dead = dead; }

void nr_ref_qp_queues(int engine, int qpn, long long sq_base, int sq_log_stride,
                      int sq_log_depth) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  if (qp == NULL) return;
  qp->sq_base = (uint64_t)sq_base;
  qp->sq_log_stride = sq_log_stride;
  qp->sq_log_depth = sq_log_depth;
}

void nr_ref_mr_table(int engine, int key, long long table_pa, long long bytes) {
  mr_t *mr = find_mr(engines[engine], (uint32_t)key);
  if (mr == NULL) return;
  mr->table_pa = (uint64_t)table_pa;
  mr->table_bytes = (uint64_t)bytes;
}

void nr_ref_host_fault(int engine, long long addr, long long length, int reads, int writes) {
  engine_t *e = engines[engine];
  fault_t *f;
  if (e->fault_count == MAX_FAULTS || length <= 0) return;
  f = &e->faults[e->fault_count++];
  f->first = (uint64_t)addr;
  f->last = (uint64_t)addr + (uint64_t)length - 1;
  f->reads = reads;
  f->writes = writes;
}

void nr_ref_clear_faults(int engine) { engines[engine]->fault_count = 0; }

void nr_ref_expect_event(int engine, int qpn) { engines[engine]->event_qpn[qpn & (NUM_QPS - 1)]++; }

void nr_ref_cq_drop(int engine, int cqn) { engines[engine]->cq_drop[cqn % NUM_CQS] = 1; }

/* A CQ that software does not poll holds this many CQEs, and later ones are
 * dropped when it overruns */
void nr_ref_cq_room(int engine, int cqn, int count) {
  engines[engine]->cq_room[cqn % NUM_CQS] = count;
}

void nr_ref_fail_wr(int engine, int qpn, int wqe_index, int status, int peer_error) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  if (qp == NULL) return;
  qp->fail_index = wqe_index & 0xffff;
  qp->fail_status = status;
  qp->fail_peer = peer_error;
}

void nr_ref_flush_wr(int engine, int qpn, int wqe_index) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  if (qp == NULL) return;
  qp->flush_index = wqe_index & 0xffff;
}

/* From now on the QP's WRs may each succeed, in order, until one fails with
 * RETRY_EXC_ERR, which the rest follow with flush errors. Only QPs that
 * signal every WR can be aborted. The memory those WRs may have reached,
 * and the peer's posted receive buffers, are marked as either value. */
static void mark_any(engine_t *e, const sge_t *sge, int count) {
  int k;
  uint32_t j;
  for (k = 0; k < count; k++) {
    if (find_mr(e, sge[k].key) == NULL) continue;
    for (j = 0; j < sge[k].length; j++) mem_put(e, translate(e, sge[k].key, sge[k].addr + j), -1);
  }
}

static void mark_wr(int engine, const wr_t *wr) {
  engine_t *remote = engines[1 - engine];
  int length = sge_total(wr->sge, wr->num_sge);
  int k;
  if ((wr->opcode == WQE_WRITE || wr->opcode == WQE_WRITE_IMM) &&
      find_mr(remote, wr->rkey) != NULL) {
    for (k = 0; k < length; k++) {
      mem_put(remote, translate(remote, wr->rkey, wr->raddr + (uint64_t)k), -1);
    }
  }
  if (wr->opcode == WQE_READ || wr->opcode >= WQE_CMP_SWAP) {
    mark_any(engines[engine], wr->sge, wr->num_sge);
  }
  if (wr->opcode >= WQE_CMP_SWAP && find_mr(remote, wr->rkey) != NULL) {
    for (k = 0; k < 8; k++) {
      mem_put(remote, translate(remote, wr->rkey, wr->raddr + (uint64_t)k), -1);
    }
  }
}

/* As nr_ref_qp_abort, but the WR that fails does so with the given status,
 * and for a responder error (REM_INV_REQ_ERR, REM_ACCESS_ERR or REM_OP_ERR)
 * the peer moves to Error as well. WR_FLUSH_ERR ends the abort of a QP that
 * only the test moves to Error. */
void nr_ref_qp_abort_status(int engine, int qpn, int status) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  if (qp == NULL) return;
  qp->abort_status = status;
  nr_ref_qp_abort(engine, qpn);
}

void nr_ref_qp_abort(int engine, int qpn) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  engine_t *remote = engines[1 - engine];
  qp_t *peer;
  int i;
  if (qp == NULL || qp->aborted) return;
  peer = qp->dest_qpn >= 0 ? remote->qps[qp->dest_qpn & (NUM_QPS - 1)] : NULL;
  qp->aborted = 1;
  if (qp->abort_status == 0) qp->abort_status = WC_RETRY_EXC_ERR;
  for (i = qp->sq_next; i < qp->sq_count; i++) mark_wr(engine, &qp->sq[i]);
  if (peer != NULL) {
    for (i = peer->rq_next; i < peer->rq_count; i++) {
      mark_any(remote, peer->rq[i].sge, peer->rq[i].num_sge);
    }
  }
}

/* The WR that ends an abort may also complete with WR_FLUSH_ERR, for a move
 * to Error that the test raced against the failure */
void nr_ref_qp_abort_flush_ok(int engine, int qpn) {
  qp_t *qp = engines[engine]->qps[qpn & (NUM_QPS - 1)];
  if (qp != NULL) qp->abort_flush_ok = 1;
}

static const char *status_name(int status);

static int check_aborted(int engine, qp_t *qp, long long wr_id, int status) {
  wr_t *wr;
  int ends = status == qp->abort_status || (qp->abort_flush_ok && status == WC_WR_FLUSH_ERR);
  if (qp->sq_next >= qp->sq_count) {
    snprintf(message, sizeof(message), "engine %d: CQE after every WR of aborted QP 0x%06x",
             engine, qp->qpn);
    return NR_REF_UNEXPECTED;
  }
  wr = &qp->sq[qp->sq_next];
  if (wr->wr_id != (uint64_t)wr_id) {
    snprintf(message, sizeof(message),
             "engine %d: aborted QP 0x%06x completed wr_id 0x%llx, expected 0x%llx", engine,
             qp->qpn, (unsigned long long)wr_id, (unsigned long long)wr->wr_id);
    return NR_REF_MISMATCH;
  }
  if ((qp->abort_failed && status != WC_WR_FLUSH_ERR) ||
      (!qp->abort_failed && status != WC_SUCCESS && !ends)) {
    snprintf(message, sizeof(message),
             "engine %d: aborted QP 0x%06x wr_id 0x%llx has status %s, expected %s", engine,
             qp->qpn, (unsigned long long)wr_id, status_name(status),
             qp->abort_failed ? "WR_FLUSH_ERR" : "SUCCESS or its abort status");
    return NR_REF_MISMATCH;
  }
  qp->sq_next++;
  if (!qp->abort_failed && ends) {
    qp_t *peer = qp->dest_qpn >= 0 ? engines[1 - engine]->qps[qp->dest_qpn & (NUM_QPS - 1)]
                                   : NULL;
    qp->abort_failed = 1;
    move_to_error(engine, qp);
    if ((qp->abort_status == WC_REM_INV_REQ_ERR || qp->abort_status == WC_REM_ACCESS_ERR ||
         qp->abort_status == WC_REM_OP_ERR) &&
        peer != NULL) {
      move_to_error(1 - engine, peer);
      flush(1 - engine, peer);
    }
    while (qp->rq_next < qp->rq_count) {
      complete_recv(engine, qp, &qp->rq[qp->rq_next], WC_WR_FLUSH_ERR, WC_OP_RECV, 0, 0, 0, 0);
      qp->rq_next++;
    }
  }
  return NR_REF_OK;
}

void nr_ref_run(void) {
  int progress = 1;
  int engine;
  int qpn;
  while (progress) {
    progress = 0;
    for (engine = 0; engine < ENGINES; engine++) {
      for (qpn = 0; qpn < NUM_QPS; qpn++) {
        if (engines[engine]->qps[qpn] != NULL) progress |= run_qp(engine, engines[engine]->qps[qpn]);
      }
    }
  }
}

/* -----------------------------------------------------------------------------
 * DPI: checks
 * ----------------------------------------------------------------------------- */

static const char *status_name(int status) {
  switch (status) {
    case WC_SUCCESS: return "SUCCESS";
    case WC_LOC_LEN_ERR: return "LOC_LEN_ERR";
    case WC_LOC_QP_OP_ERR: return "LOC_QP_OP_ERR";
    case WC_LOC_PROT_ERR: return "LOC_PROT_ERR";
    case WC_WR_FLUSH_ERR: return "WR_FLUSH_ERR";
    case WC_REM_INV_REQ_ERR: return "REM_INV_REQ_ERR";
    case WC_REM_ACCESS_ERR: return "REM_ACCESS_ERR";
    case WC_REM_OP_ERR: return "REM_OP_ERR";
    case WC_RETRY_EXC_ERR: return "RETRY_EXC_ERR";
    case WC_RNR_RETRY_EXC_ERR: return "RNR_RETRY_EXC_ERR";
    default: return "?";
  }
}

static void describe(char *text, size_t size, const cqe_t *c) {
  snprintf(text, size,
           "cq %d qpn 0x%06x %s wqe %d wr_id 0x%llx opcode %d status %s bytes %u imm 0x%08x "
           "src 0x%06x flags 0x%02x",
           c->cqn, c->qpn, c->receive ? "recv" : "send", c->wqe_index,
           (unsigned long long)c->wr_id, c->opcode, status_name(c->status), c->byte_len, c->imm,
           c->src_qp, c->flags);
}

/* The stream of a CQE is its CQ, QP and queue. Streams interleave freely in
 * a CQ, but each stream completes in posting order. */
int nr_ref_check_cqe(int engine, int cqn, long long wr_id, int byte_len, int imm, int qpn,
                     int src_qp, int wqe_index, int opcode, int status, int flags) {
  engine_t *e = engines[engine];
  int receive = (opcode & 0x80) != 0 && status == WC_SUCCESS;
  cqe_t seen;
  cqe_t *c = NULL;
  char want[MESSAGE_BYTES / 2];
  char got[MESSAGE_BYTES / 2];
  int i;
  int ok;

  memset(&seen, 0, sizeof(seen));
  seen.cqn = cqn;
  seen.wr_id = (uint64_t)wr_id;
  seen.byte_len = (uint32_t)byte_len;
  seen.imm = (uint32_t)imm;
  seen.qpn = qpn;
  seen.src_qp = src_qp;
  seen.wqe_index = wqe_index;
  seen.opcode = opcode;
  seen.status = status;
  seen.flags = flags & CQE_FLAG_IMM;
  seen.receive = receive;
  describe(got, sizeof(got), &seen);

  if (!receive && e->qps[qpn & (NUM_QPS - 1)] != NULL && e->qps[qpn & (NUM_QPS - 1)]->aborted) {
    return check_aborted(engine, e->qps[qpn & (NUM_QPS - 1)], wr_id, status);
  }

  /* Error CQEs carry no reliable opcode, so the stream is found by wr_id */
  for (i = 0; i < e->cqe_count; i++) {
    cqe_t *x = &e->cqes[i];
    if (x->seen || x->cqn != cqn || x->qpn != qpn) continue;
    if (status == WC_SUCCESS && x->receive != receive) continue;
    if (status != WC_SUCCESS && x->wr_id != (uint64_t)wr_id &&
        !(x->wr_id_any && x->wqe_index == wqe_index))
      continue;
    c = x;
    break;
  }
  if (c == NULL) {
    snprintf(message, sizeof(message), "engine %d: unexpected CQE %s", engine, got);
    return NR_REF_UNEXPECTED;
  }
  /* The first unseen CQE of the stream must be this one */
  for (i = 0; i < e->cqe_count; i++) {
    cqe_t *x = &e->cqes[i];
    if (x->seen || x->cqn != cqn || x->qpn != qpn || x->receive != c->receive) continue;
    c = x;
    break;
  }
  c->seen = 1;

  ok = (c->wr_id == seen.wr_id || c->wr_id_any) && c->status == seen.status &&
       c->qpn == seen.qpn && c->wqe_index == seen.wqe_index;
  if (c->status == WC_SUCCESS) {
    ok = ok && c->opcode == seen.opcode;
    if (c->receive) {
      ok = ok && c->byte_len == seen.byte_len && c->src_qp == seen.src_qp &&
           c->flags == seen.flags && (!(c->flags & CQE_FLAG_IMM) || c->imm == seen.imm);
    } else if (c->opcode == WC_OP_RDMA_READ) {
      ok = ok && c->byte_len == seen.byte_len;
    }
  }
  if (ok) return NR_REF_OK;
  describe(want, sizeof(want), c);
  snprintf(message, sizeof(message), "engine %d: CQE mismatch, expected %s, seen %s", engine,
           want, got);
  return NR_REF_MISMATCH;
}

/* ImmDt as the wire carries it, first byte in bits 31:24. WQE byte 4 goes
 * first, and the driver packs WQE bytes 4 to 7 little-endian into imm. */
static uint32_t wire_immediate(uint32_t imm) {
  return (imm & 0xffu) << 24 | (imm & 0xff00u) << 8 | (imm >> 8 & 0xff00u) | imm >> 24;
}

/* A request with ImmDt sent by engine toward dest_qpn must carry the
 * immediate of a Send or Write with Immediate posted on its QP, and its SE
 * bit must equal that WR's solicited flag. A resend repeats an older WR, so
 * every posted WR of the QP is a candidate. */
int nr_ref_check_immediate(int engine, int dest_qpn, int write, int wire, int solicited) {
  qp_t *peer = engines[1 - engine]->qps[dest_qpn & (NUM_QPS - 1)];
  qp_t *qp = NULL;
  int opcode = write ? WQE_WRITE_IMM : WQE_SEND_IMM;
  const char *kind = write ? "Write" : "Send";
  int se_wrong = 0;
  int reversed = 0;
  int i;

  if (peer != NULL && peer->dest_qpn >= 0) {
    qp = engines[engine]->qps[peer->dest_qpn & (NUM_QPS - 1)];
  }
  if (qp == NULL || qp->dest_qpn != (dest_qpn & (NUM_QPS - 1))) {
    snprintf(message, sizeof(message),
             "engine %d: %s with Immediate toward QP 0x%06x from no QP the model knows", engine,
             kind, dest_qpn);
    return NR_REF_UNEXPECTED;
  }
  for (i = 0; i < qp->sq_count; i++) {
    const wr_t *wr = &qp->sq[i];
    if (wr->opcode != opcode) continue;
    if (wire_immediate(wr->imm) != (uint32_t)wire) {
      if (wr->imm == (uint32_t)wire) reversed = 1;
      continue;
    }
    if (((wr->flags & WQE_FLAG_SOLICITED) != 0) == (solicited != 0)) return NR_REF_OK;
    se_wrong = 1;
  }
  if (se_wrong) {
    snprintf(message, sizeof(message),
             "engine %d: QP 0x%06x %s with Immediate, ImmDt %02x %02x %02x %02x, has SE %d "
             "where the WR's solicited flag is %d",
             engine, qp->qpn, kind, (uint32_t)wire >> 24, (uint32_t)wire >> 16 & 0xff,
             (uint32_t)wire >> 8 & 0xff, (uint32_t)wire & 0xff, solicited != 0, solicited == 0);
  } else {
    snprintf(message, sizeof(message),
             "engine %d: QP 0x%06x %s with Immediate carries ImmDt %02x %02x %02x %02x, which "
             "is the WQE bytes 4 to 7 of no posted WR%s",
             engine, qp->qpn, kind, (uint32_t)wire >> 24, (uint32_t)wire >> 16 & 0xff,
             (uint32_t)wire >> 8 & 0xff, (uint32_t)wire & 0xff,
             reversed ? " (a WR holds them in reverse order)" : "");
  }
  return NR_REF_MISMATCH;
}

int nr_ref_check_event(int engine, int type, int number) {
  engine_t *e = engines[engine];
  if (type != EV_QP_ERROR) return NR_REF_OK;
  if (e->event_qpn[number & (NUM_QPS - 1)] > 0) {
    e->event_qpn[number & (NUM_QPS - 1)]--;
    return NR_REF_OK;
  }
  snprintf(message, sizeof(message), "engine %d: unexpected QP error event for QPN 0x%06x",
           engine, number);
  return NR_REF_UNEXPECTED;
}

int nr_ref_pending(int engine) {
  engine_t *e = engines[engine];
  int count = 0;
  int i;
  pending_text[0] = 0;
  for (i = 0; i < e->cqe_count; i++) {
    if (e->cqes[i].seen) continue;
    if (count == 0) describe(pending_text, sizeof(pending_text), &e->cqes[i]);
    count++;
  }
  for (i = 0; i < NUM_QPS; i++) {
    qp_t *qp = e->qps[i];
    if (qp == NULL || !qp->aborted || qp->sq_next >= qp->sq_count) continue;
    if (count == 0) {
      snprintf(pending_text, sizeof(pending_text), "aborted QP 0x%06x wr_id 0x%llx", qp->qpn,
               (unsigned long long)qp->sq[qp->sq_next].wr_id);
    }
    count++;
  }
  return count;
}

/* Send CQEs of one QP still owed, counting each WR left of an aborted QP */
int nr_ref_pending_qp(int engine, int qpn) {
  engine_t *e = engines[engine];
  qp_t *qp = e->qps[qpn & (NUM_QPS - 1)];
  int count = 0;
  int i;
  for (i = 0; i < e->cqe_count; i++) {
    cqe_t *c = &e->cqes[i];
    if (!c->seen && !c->receive && c->qpn == (qpn & (NUM_QPS - 1))) count++;
  }
  if (qp != NULL && qp->aborted && qp->sq_next < qp->sq_count) {
    count += qp->sq_count - qp->sq_next;
  }
  return count;
}

int nr_ref_events_pending(int engine) {
  int count = 0;
  int i;
  for (i = 0; i < NUM_QPS; i++) count += engines[engine]->event_qpn[i];
  return count;
}

const char *nr_ref_pending_text(int engine) {
  (void)nr_ref_pending(engine);
  return pending_text;
}

const char *nr_ref_message(void) { return message; }
