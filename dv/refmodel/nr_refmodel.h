/* =============================================================================
 * nr_refmodel.h
 * Transaction-level reference model, DPI entry points
 * ============================================================================= */

#ifndef NR_REFMODEL_H
#define NR_REFMODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* -----------------------------------------------------------------------------
 * Results
 * ----------------------------------------------------------------------------- */

#define NR_REF_OK            0
#define NR_REF_MISMATCH      1
#define NR_REF_UNEXPECTED    2

/* Byte values returned by nr_ref_mem_get besides 0..255 */
#define NR_REF_BYTE_UNTRACKED (-1)
#define NR_REF_BYTE_ANY       (-2)

/* -----------------------------------------------------------------------------
 * Setup, as the driver performs it
 * ----------------------------------------------------------------------------- */

void nr_ref_init(void);
void nr_ref_mem_set(int engine, long long addr, int value);
int  nr_ref_mem_get(int engine, long long addr);
void nr_ref_region(int engine, long long addr, long long length);
int  nr_ref_region_count(int engine);
int  nr_ref_regions_dropped(int engine);
void nr_ref_region_get(int engine, int index, long long *addr, long long *length);

void nr_ref_create_cq(int engine, int cqn, int log_size);
void nr_ref_create_qp(int engine, int qpn, int pd, int scq, int rcq, int sig_all);
void nr_ref_modify_qp(int engine, int qpn, int mask, int state, int dest_qpn, int retry,
                      int rnr_retry, int access, int max_rd, int max_dest_rd);
void nr_ref_destroy_qp(int engine, int qpn);
void nr_ref_reg_mr(int engine, int key, int pd, int access, int page_size, long long base_va,
                   long long length);
void nr_ref_mr_page(int engine, int key, int index, long long pa);
void nr_ref_dereg_mr(int engine, int key);

/* -----------------------------------------------------------------------------
 * Work requests and the link
 * ----------------------------------------------------------------------------- */

void nr_ref_sge(int engine, long long addr, int length, int key);
void nr_ref_post_send(int engine, int qpn, int wqe_index, int opcode, int flags, int imm,
                      long long wr_id, long long raddr, int rkey, long long swap_add,
                      long long compare);
void nr_ref_post_recv(int engine, int qpn, int wqe_index, long long wr_id);
void nr_ref_link_dead(int dead);
void nr_ref_qp_queues(int engine, int qpn, long long sq_base, int sq_log_stride,
                      int sq_log_depth);
void nr_ref_mr_table(int engine, int key, long long table_pa, long long bytes);
void nr_ref_host_fault(int engine, long long addr, long long length, int reads, int writes);
void nr_ref_clear_faults(int engine);
void nr_ref_expect_event(int engine, int qpn);
void nr_ref_cq_drop(int engine, int cqn);
void nr_ref_cq_room(int engine, int cqn, int count);
void nr_ref_fail_wr(int engine, int qpn, int wqe_index, int status, int peer_error);
void nr_ref_flush_wr(int engine, int qpn, int wqe_index);
void nr_ref_qp_abort(int engine, int qpn);
void nr_ref_qp_abort_status(int engine, int qpn, int status);
void nr_ref_qp_abort_flush_ok(int engine, int qpn);
void nr_ref_run(void);

/* -----------------------------------------------------------------------------
 * Checks
 * ----------------------------------------------------------------------------- */

int nr_ref_check_cqe(int engine, int cqn, long long wr_id, int byte_len, int imm, int qpn,
                     int src_qp, int wqe_index, int opcode, int status, int flags);
int nr_ref_check_immediate(int engine, int dest_qpn, int write, int wire, int solicited);
int nr_ref_check_event(int engine, int type, int number);
int nr_ref_pending(int engine);
int nr_ref_pending_qp(int engine, int qpn);
int nr_ref_events_pending(int engine);
const char *nr_ref_pending_text(int engine);
const char *nr_ref_message(void);

#ifdef __cplusplus
}
#endif

#endif
