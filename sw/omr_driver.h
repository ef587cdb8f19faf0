/*
 * omr_driver.h: small firmware driver for Omaha-RNIC.
 *
 * The driver reaches the block only through the access functions of struct omr_dev: 32-bit
 * register reads and writes at byte offsets of the register map (sw/omr_regs.h), and DRAM reads
 * and writes for the structures firmware keeps in memory (send queues, CQ rings, QP contexts are
 * owned by the block once created). It creates QPs and CQs, posts send WQEs, rings doorbells and
 * polls CQs. It allocates nothing; the caller owns every buffer.
 */
#ifndef OMR_DRIVER_H
#define OMR_DRIVER_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Return codes */
#define OMR_OK 0
#define OMR_ERR_ID (-1)      /* identification register does not read 'OMRC' */
#define OMR_ERR_TIMEOUT (-2) /* a busy or init_done poll ran out of tries */
#define OMR_ERR_ARG (-3)     /* argument out of range */
#define OMR_ERR_FULL (-4)    /* send queue full */
#define OMR_EMPTY 1          /* omr_cq_poll: no new CQE */

/* Access to the block and to DRAM */
struct omr_dev {
    void *ctx;
    uint32_t (*reg_read)(void *ctx, uint32_t offset);
    void (*reg_write)(void *ctx, uint32_t offset, uint32_t value);
    void (*mem_write)(void *ctx, uint64_t addr, const void *buf, size_t len);
    void (*mem_read)(void *ctx, uint64_t addr, void *buf, size_t len);
    uint32_t poll_limit; /* tries of a busy poll before OMR_ERR_TIMEOUT */
    uint32_t num_qp;     /* filled in by omr_init from CONFIG */
    uint32_t num_cq;
};

/* Global configuration */
struct omr_init_cfg {
    uint64_t src_mac; /* 48 bits */
    uint32_t src_ip;
    uint16_t udp_port; /* 0: keep the reset value 0x4D52 */
    uint64_t ctx_base; /* DRAM base of the QP contexts, 128-byte aligned */
};

/* QP attributes written into the context at creation (Data structures, QP context) */
struct omr_qp_attr {
    uint32_t qpn;
    uint8_t svc_class; /* 0..3 */
    uint8_t retx_mode; /* 0 Go-Back-N, 1 selective repeat */
    uint8_t mtu_code;  /* MTU = 128 << code, 1..5 */
    uint8_t burst;     /* packets per scheduler turn, 0 = 256 */
    uint8_t vlan_en;
    uint16_t vlan_tci;
    uint8_t retry_limit;
    uint8_t rnr_limit;
    uint8_t timeout;
    uint8_t min_rnr;
    uint64_t dmac; /* 48 bits */
    uint16_t sport;
    uint32_t dip;
    uint32_t rqpn;
    uint8_t dscp;
    uint64_t sq_base; /* 64-byte aligned */
    uint8_t sq_log;   /* log2 of SQ size in 64-byte segments */
    uint64_t rq_base;
    uint8_t rq_log;
    uint16_t pd;
    uint16_t send_cq;
    uint16_t recv_cq;
    uint16_t rate;   /* bytes per rate tick, 0 = unlimited */
    uint16_t bucket; /* 64-byte units */
    uint32_t start_psn; /* next_psn and una_psn of the requester */
    uint32_t peer_psn;  /* expected PSN of the responder */
};

/* Send queue state kept by the driver */
struct omr_sq {
    uint32_t qpn;
    uint64_t base;
    uint8_t log;
    uint16_t pi; /* producer index in segments, modulo 2^16 */
    uint16_t ci; /* consumer index as known from CQEs (wqe_idx + segments) */
};

/* Scatter/gather element */
struct omr_sge {
    uint64_t addr;
    uint32_t len;
    uint32_t lkey;
};

/* Send work request */
struct omr_send_wr {
    uint8_t opcode; /* OMR_WQE_OP_* of omr_defs.vh: 0 WRITE, 1 WRITE_IMM, 2 SEND, 3 SEND_IMM,
                       4 READ */
    uint8_t signaled;
    uint8_t solicited;
    uint64_t wr_id;
    uint64_t raddr;
    uint32_t rkey;
    uint32_t imm;
    uint32_t num_sge; /* 0..16 */
    const struct omr_sge *sge;
};

/* Receive queue state kept by the driver */
struct omr_rq {
    uint32_t qpn;
    uint64_t base; /* 64-byte aligned ring of 2^log segments */
    uint8_t log;
    uint16_t pi; /* producer index in segments, modulo 2^16 */
    uint16_t ci; /* consumer index as known from receive CQEs */
};

/* Receive work request: the buffers a Send (or the WQE a Write with immediate) consumes */
struct omr_recv_wr {
    uint64_t wr_id;
    uint32_t num_sge; /* 0..16 */
    const struct omr_sge *sge;
};

/* Completion queue state kept by the driver */
struct omr_cq {
    uint32_t cqn;
    uint64_t base; /* 32-byte aligned ring of 2^log CQEs, zeroed by the caller */
    uint8_t log;
    uint16_t ci; /* consumer index, modulo 2^16 */
};

/* A CQE as read from the ring */
struct omr_cqe {
    uint64_t wr_id;
    uint32_t byte_len;
    uint32_t imm;
    uint32_t qpn;
    uint8_t opcode;
    uint8_t status;
    uint8_t flags;
    uint16_t wqe_idx;
};

int omr_init(struct omr_dev *dev, const struct omr_init_cfg *cfg);
int omr_qp_write_ctx(struct omr_dev *dev, uint32_t qpn, const uint64_t line[16], uint16_t mask);
int omr_qp_read_ctx(struct omr_dev *dev, uint32_t qpn, uint64_t line[16]);
int omr_qp_create(struct omr_dev *dev, const struct omr_qp_attr *attr, struct omr_sq *sq);
int omr_post_send(struct omr_dev *dev, struct omr_sq *sq, const struct omr_send_wr *wr);
int omr_post_recv(struct omr_dev *dev, struct omr_rq *rq, const struct omr_recv_wr *wr);
void omr_ring_sq(struct omr_dev *dev, const struct omr_sq *sq);
void omr_ring_rq(struct omr_dev *dev, uint32_t qpn, uint16_t rq_pi);
int omr_cq_create(struct omr_dev *dev, struct omr_cq *cq, uint8_t vector, int irq_en);
int omr_cq_poll(struct omr_dev *dev, struct omr_cq *cq, struct omr_cqe *cqe);
int omr_cq_read_pi(struct omr_dev *dev, uint32_t cqn, uint16_t *pi);

#ifdef __cplusplus
}
#endif

#endif /* OMR_DRIVER_H */
