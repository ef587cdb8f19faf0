/*
 * omr_driver.c: small firmware driver for Omaha-RNIC (see omr_driver.h).
 *
 * Register offsets and fields come from the generated register header omr_regs.h. The bit
 * positions of the QP context, the send WQE and the CQE follow the specification's data
 * structures (QP context, Send WQE and CQE tables); they are repeated here as constants
 * because software sees those structures only in DRAM.
 */
#include "omr_driver.h"

#include <stddef.h>
#include <string.h>

#include "omr_regs.h"

#define REG(field) ((uint32_t)offsetof(omr_regs_t, field))
#define OMR_ID_VALUE 0x4F4D5243u

/* QP context bit positions (1024-bit line) */
#define CTX_STATE_LSB 0
#define CTX_CLASS_LSB 8
#define CTX_RETX_MODE_LSB 10
#define CTX_VLAN_EN_LSB 11
#define CTX_MTU_LSB 12
#define CTX_VLAN_TCI_LSB 16
#define CTX_BURST_LSB 32
#define CTX_RETRY_LIMIT_LSB 40
#define CTX_RNR_LIMIT_LSB 44
#define CTX_TIMEOUT_LSB 48
#define CTX_MIN_RNR_LSB 56
#define CTX_DMAC_LSB 64
#define CTX_SPORT_LSB 112
#define CTX_DIP_LSB 128
#define CTX_RQPN_LSB 160
#define CTX_DSCP_LSB 184
#define CTX_SQ_BASE_LSB 192
#define CTX_SQ_LOG_LSB 240
#define CTX_RQ_LOG_LSB 244
#define CTX_PD_LSB 248
#define CTX_RQ_BASE_LSB 256
#define CTX_SCQ_LSB 304
#define CTX_RCQ_LSB 320
#define CTX_PD_HI_LSB 336
#define CTX_RATE_LSB 352
#define CTX_BUCKET_LSB 368
#define CTX_NPSN_LSB 384
#define CTX_UNA_PSN_LSB 576
#define CTX_UNA_WQE_PSN_LSB 600
#define CTX_EPSN_LSB 640
#define QPS_RESET 0u
#define QPS_RTS 2u

/* Send WQE: segment 0 byte offsets, SGE layout */
#define WQE_SEG_BYTES 64u
#define WQE_SGES_IN_CTRL 2u
#define WQE_SGES_IN_EXT 4u
#define WQE_MAX_SGE 16u
#define WQE_FLAG_SIGNALED 0x01u
#define WQE_FLAG_SOLICITED 0x02u

/* CQE */
#define CQE_BYTES 32u
#define CQE_OWNER_BYTE 31u

/* CQ commands */
#define CQ_OP_CREATE 0u
#define CQ_OP_READ 1u

static void put_bits(uint64_t line[16], unsigned lsb, unsigned width, uint64_t value)
{
    unsigned i;
    for (i = 0; i < width; i++) {
        unsigned bit = lsb + i;
        uint64_t mask = (uint64_t)1 << (bit % 64u);
        if ((value >> i) & 1u) {
            line[bit / 64u] |= mask;
        } else {
            line[bit / 64u] &= ~mask;
        }
    }
}

static void put_le(uint8_t *buf, unsigned offset, unsigned bytes, uint64_t value)
{
    unsigned i;
    for (i = 0; i < bytes; i++) {
        buf[offset + i] = (uint8_t)(value >> (8u * i));
    }
}

static uint64_t get_le(const uint8_t *buf, unsigned offset, unsigned bytes)
{
    uint64_t value = 0;
    unsigned i;
    for (i = 0; i < bytes; i++) {
        value |= (uint64_t)buf[offset + i] << (8u * i);
    }
    return value;
}

static uint32_t db_offset(uint32_t qpn, int rq)
{
    return REG(DB) + qpn * (uint32_t)sizeof(omr_regs__db_page_t__stride1000_t) +
           (rq ? (uint32_t)offsetof(omr_regs__db_page_t__stride1000_t, RQ_DB)
               : (uint32_t)offsetof(omr_regs__db_page_t__stride1000_t, SQ_DB));
}

static int wait_clear(struct omr_dev *dev, uint32_t offset, uint32_t mask)
{
    uint32_t tries;
    for (tries = 0; tries < dev->poll_limit; tries++) {
        if ((dev->reg_read(dev->ctx, offset) & mask) == 0) {
            return OMR_OK;
        }
    }
    return OMR_ERR_TIMEOUT;
}

int omr_init(struct omr_dev *dev, const struct omr_init_cfg *cfg)
{
    uint32_t tries;
    uint32_t config;

    if (dev->reg_read(dev->ctx, REG(ID)) != OMR_ID_VALUE) {
        return OMR_ERR_ID;
    }
    config = dev->reg_read(dev->ctx, REG(CONFIG));
    dev->num_qp = 1u << ((config & OMR_REGS__CONFIG__QPN_W_bm) >> OMR_REGS__CONFIG__QPN_W_bp);
    dev->num_cq = 1u << ((config & OMR_REGS__CONFIG__CQN_W_bm) >> OMR_REGS__CONFIG__CQN_W_bp);
    for (tries = 0; tries < dev->poll_limit; tries++) {
        if (dev->reg_read(dev->ctx, REG(STATUS)) & OMR_REGS__STATUS__INIT_DONE_bm) {
            break;
        }
    }
    if (tries == dev->poll_limit) {
        return OMR_ERR_TIMEOUT;
    }
    if ((cfg->ctx_base & 0x7Fu) != 0) {
        return OMR_ERR_ARG;
    }
    dev->reg_write(dev->ctx, REG(SRC_MAC_LO), (uint32_t)cfg->src_mac);
    dev->reg_write(dev->ctx, REG(SRC_MAC_HI), (uint32_t)(cfg->src_mac >> 32) & 0xFFFFu);
    dev->reg_write(dev->ctx, REG(SRC_IP), cfg->src_ip);
    if (cfg->udp_port != 0) {
        dev->reg_write(dev->ctx, REG(UDP_PORT), cfg->udp_port);
    }
    dev->reg_write(dev->ctx, REG(CTX_BASE_LO), (uint32_t)cfg->ctx_base);
    dev->reg_write(dev->ctx, REG(CTX_BASE_HI), (uint32_t)(cfg->ctx_base >> 32) & 0xFFFFu);
    dev->reg_write(dev->ctx, REG(CTRL), OMR_REGS__CTRL__ENABLE_bm);
    return OMR_OK;
}

int omr_qp_write_ctx(struct omr_dev *dev, uint32_t qpn, const uint64_t line[16], uint16_t mask)
{
    unsigned w;

    if (qpn >= dev->num_qp) {
        return OMR_ERR_ARG;
    }
    if (wait_clear(dev, REG(QP_CMD), OMR_REGS__QP_CMD__BUSY_bm) != OMR_OK) {
        return OMR_ERR_TIMEOUT;
    }
    for (w = 0; w < 16; w++) {
        if (mask & (1u << w)) {
            dev->reg_write(dev->ctx, REG(QP_CTX_DATA) + 8u * w, (uint32_t)line[w]);
            dev->reg_write(dev->ctx, REG(QP_CTX_DATA) + 8u * w + 4u, (uint32_t)(line[w] >> 32));
        }
    }
    dev->reg_write(dev->ctx, REG(QP_CTX_MASK), mask);
    dev->reg_write(dev->ctx, REG(QP_CMD), qpn << OMR_REGS__QP_CMD__QPN_bp);
    return wait_clear(dev, REG(QP_CMD), OMR_REGS__QP_CMD__BUSY_bm);
}

int omr_qp_read_ctx(struct omr_dev *dev, uint32_t qpn, uint64_t line[16])
{
    unsigned w;

    if (qpn >= dev->num_qp) {
        return OMR_ERR_ARG;
    }
    if (wait_clear(dev, REG(QP_CMD), OMR_REGS__QP_CMD__BUSY_bm) != OMR_OK) {
        return OMR_ERR_TIMEOUT;
    }
    dev->reg_write(dev->ctx, REG(QP_CMD),
                   (qpn << OMR_REGS__QP_CMD__QPN_bp) | OMR_REGS__QP_CMD__OP_bm);
    if (wait_clear(dev, REG(QP_CMD), OMR_REGS__QP_CMD__BUSY_bm) != OMR_OK) {
        return OMR_ERR_TIMEOUT;
    }
    for (w = 0; w < 16; w++) {
        uint64_t lo = dev->reg_read(dev->ctx, REG(QP_CTX_DATA) + 8u * w);
        uint64_t hi = dev->reg_read(dev->ctx, REG(QP_CTX_DATA) + 8u * w + 4u);
        line[w] = lo | (hi << 32);
    }
    return OMR_OK;
}

int omr_qp_create(struct omr_dev *dev, const struct omr_qp_attr *a, struct omr_sq *sq)
{
    uint64_t line[16];
    int rc;

    if (a->qpn >= dev->num_qp || a->svc_class > 3 || a->mtu_code < 1 || a->mtu_code > 5 ||
        a->sq_log < 4 || a->sq_log > 15 || (a->sq_base & 0x3Fu) != 0) {
        return OMR_ERR_ARG;
    }
    memset(line, 0, sizeof(line));
    put_bits(line, CTX_STATE_LSB, 3, QPS_RESET);
    put_bits(line, CTX_CLASS_LSB, 2, a->svc_class);
    put_bits(line, CTX_RETX_MODE_LSB, 1, a->retx_mode);
    put_bits(line, CTX_VLAN_EN_LSB, 1, a->vlan_en);
    put_bits(line, CTX_MTU_LSB, 3, a->mtu_code);
    put_bits(line, CTX_VLAN_TCI_LSB, 16, a->vlan_tci);
    put_bits(line, CTX_BURST_LSB, 8, a->burst);
    put_bits(line, CTX_RETRY_LIMIT_LSB, 3, a->retry_limit);
    put_bits(line, CTX_RNR_LIMIT_LSB, 3, a->rnr_limit);
    put_bits(line, CTX_TIMEOUT_LSB, 5, a->timeout);
    put_bits(line, CTX_MIN_RNR_LSB, 5, a->min_rnr);
    put_bits(line, CTX_DMAC_LSB, 48, a->dmac);
    put_bits(line, CTX_SPORT_LSB, 16, a->sport);
    put_bits(line, CTX_DIP_LSB, 32, a->dip);
    put_bits(line, CTX_RQPN_LSB, 24, a->rqpn);
    put_bits(line, CTX_DSCP_LSB, 6, a->dscp);
    put_bits(line, CTX_SQ_BASE_LSB, 48, a->sq_base);
    put_bits(line, CTX_SQ_LOG_LSB, 4, a->sq_log);
    put_bits(line, CTX_RQ_LOG_LSB, 4, a->rq_log);
    put_bits(line, CTX_PD_LSB, 8, a->pd & 0xFFu);
    put_bits(line, CTX_RQ_BASE_LSB, 48, a->rq_base);
    put_bits(line, CTX_SCQ_LSB, 16, a->send_cq);
    put_bits(line, CTX_RCQ_LSB, 16, a->recv_cq);
    put_bits(line, CTX_PD_HI_LSB, 8, a->pd >> 8);
    put_bits(line, CTX_RATE_LSB, 16, a->rate);
    put_bits(line, CTX_BUCKET_LSB, 16, a->bucket);
    put_bits(line, CTX_NPSN_LSB, 24, a->start_psn);
    put_bits(line, CTX_UNA_PSN_LSB, 24, a->start_psn);
    put_bits(line, CTX_UNA_WQE_PSN_LSB, 24, a->start_psn);
    put_bits(line, CTX_EPSN_LSB, 24, a->peer_psn);

    /* Whole line in the reset state, then word 0 with ready-to-send */
    rc = omr_qp_write_ctx(dev, a->qpn, line, 0xFFFFu);
    if (rc != OMR_OK) {
        return rc;
    }
    put_bits(line, CTX_STATE_LSB, 3, QPS_RTS);
    rc = omr_qp_write_ctx(dev, a->qpn, line, 0x0001u);
    if (rc != OMR_OK) {
        return rc;
    }
    sq->qpn = a->qpn;
    sq->base = a->sq_base;
    sq->log = a->sq_log;
    sq->pi = 0;
    sq->ci = 0;
    return OMR_OK;
}

static void put_sge(uint8_t *seg, unsigned offset, const struct omr_sge *sge)
{
    put_le(seg, offset, 8, sge->addr);
    put_le(seg, offset + 8u, 4, sge->len);
    put_le(seg, offset + 12u, 4, sge->lkey);
}

int omr_post_send(struct omr_dev *dev, struct omr_sq *sq, const struct omr_send_wr *wr)
{
    uint8_t seg[WQE_SEG_BYTES];
    uint32_t nseg;
    uint32_t length = 0;
    uint32_t size = 1u << sq->log;
    uint32_t s;
    uint32_t i;

    if (wr->num_sge > WQE_MAX_SGE || wr->opcode > 4) {
        return OMR_ERR_ARG;
    }
    nseg = 1u;
    if (wr->num_sge > WQE_SGES_IN_CTRL) {
        nseg += (wr->num_sge - WQE_SGES_IN_CTRL + WQE_SGES_IN_EXT - 1u) / WQE_SGES_IN_EXT;
    }
    if ((uint16_t)(sq->pi - sq->ci) + nseg > size) {
        return OMR_ERR_FULL;
    }
    for (i = 0; i < wr->num_sge; i++) {
        length += wr->sge[i].len;
    }
    for (s = 0; s < nseg; s++) {
        uint64_t addr = sq->base + WQE_SEG_BYTES * ((uint32_t)(sq->pi + s) & (size - 1u));
        memset(seg, 0, sizeof(seg));
        if (s == 0) {
            uint8_t flags = (uint8_t)((wr->signaled ? WQE_FLAG_SIGNALED : 0u) |
                                      (wr->solicited ? WQE_FLAG_SOLICITED : 0u));
            put_le(seg, 0, 1, wr->opcode);
            put_le(seg, 1, 1, flags);
            put_le(seg, 2, 1, wr->num_sge);
            put_le(seg, 3, 1, nseg);
            put_le(seg, 4, 4, length);
            put_le(seg, 8, 8, wr->raddr);
            put_le(seg, 16, 4, wr->rkey);
            put_le(seg, 20, 4, wr->imm);
            put_le(seg, 24, 8, wr->wr_id);
            for (i = 0; i < WQE_SGES_IN_CTRL && i < wr->num_sge; i++) {
                put_sge(seg, 32u + 16u * i, &wr->sge[i]);
            }
        } else {
            uint32_t first = WQE_SGES_IN_CTRL + WQE_SGES_IN_EXT * (s - 1u);
            for (i = 0; i < WQE_SGES_IN_EXT && first + i < wr->num_sge; i++) {
                put_sge(seg, 16u * i, &wr->sge[first + i]);
            }
        }
        dev->mem_write(dev->ctx, addr, seg, sizeof(seg));
    }
    sq->pi = (uint16_t)(sq->pi + nseg);
    return OMR_OK;
}

/* A receive WQE has the send WQE's layout (Data structures, "Receive WQE"): only nsge, nseg,
 * wr_id and the SGEs are used. */
int omr_post_recv(struct omr_dev *dev, struct omr_rq *rq, const struct omr_recv_wr *wr)
{
    uint8_t seg[WQE_SEG_BYTES];
    uint32_t nseg;
    uint32_t length = 0;
    uint32_t size = 1u << rq->log;
    uint32_t s;
    uint32_t i;

    if (wr->num_sge > WQE_MAX_SGE) {
        return OMR_ERR_ARG;
    }
    nseg = 1u;
    if (wr->num_sge > WQE_SGES_IN_CTRL) {
        nseg += (wr->num_sge - WQE_SGES_IN_CTRL + WQE_SGES_IN_EXT - 1u) / WQE_SGES_IN_EXT;
    }
    if ((uint16_t)(rq->pi - rq->ci) + nseg > size) {
        return OMR_ERR_FULL;
    }
    for (i = 0; i < wr->num_sge; i++) {
        length += wr->sge[i].len;
    }
    for (s = 0; s < nseg; s++) {
        uint64_t addr = rq->base + WQE_SEG_BYTES * ((uint32_t)(rq->pi + s) & (size - 1u));
        memset(seg, 0, sizeof(seg));
        if (s == 0) {
            put_le(seg, 2, 1, wr->num_sge);
            put_le(seg, 3, 1, nseg);
            put_le(seg, 4, 4, length);
            put_le(seg, 24, 8, wr->wr_id);
            for (i = 0; i < WQE_SGES_IN_CTRL && i < wr->num_sge; i++) {
                put_sge(seg, 32u + 16u * i, &wr->sge[i]);
            }
        } else {
            uint32_t first = WQE_SGES_IN_CTRL + WQE_SGES_IN_EXT * (s - 1u);
            for (i = 0; i < WQE_SGES_IN_EXT && first + i < wr->num_sge; i++) {
                put_sge(seg, 16u * i, &wr->sge[first + i]);
            }
        }
        dev->mem_write(dev->ctx, addr, seg, sizeof(seg));
    }
    rq->pi = (uint16_t)(rq->pi + nseg);
    return OMR_OK;
}

void omr_ring_sq(struct omr_dev *dev, const struct omr_sq *sq)
{
    dev->reg_write(dev->ctx, db_offset(sq->qpn, 0), sq->pi);
}

void omr_ring_rq(struct omr_dev *dev, uint32_t qpn, uint16_t rq_pi)
{
    dev->reg_write(dev->ctx, db_offset(qpn, 1), rq_pi);
}

int omr_cq_create(struct omr_dev *dev, struct omr_cq *cq, uint8_t vector, int irq_en)
{
    if (cq->cqn >= dev->num_cq || cq->log > 15 || vector > 7 || (cq->base & 0x1Fu) != 0) {
        return OMR_ERR_ARG;
    }
    if (wait_clear(dev, REG(CQ_CMD), OMR_REGS__CQ_CMD__BUSY_bm) != OMR_OK) {
        return OMR_ERR_TIMEOUT;
    }
    dev->reg_write(dev->ctx, REG(CQ_BASE_LO), (uint32_t)cq->base);
    dev->reg_write(dev->ctx, REG(CQ_BASE_HI), (uint32_t)(cq->base >> 32) & 0xFFFFu);
    dev->reg_write(dev->ctx, REG(CQ_LOG_SIZE), cq->log);
    dev->reg_write(dev->ctx, REG(CQ_VECTOR),
                   vector | (irq_en ? OMR_REGS__CQ_VECTOR__IRQ_EN_bm : 0u));
    dev->reg_write(dev->ctx, REG(CQ_CMD), cq->cqn | (CQ_OP_CREATE << OMR_REGS__CQ_CMD__OP_bp));
    cq->ci = 0;
    return wait_clear(dev, REG(CQ_CMD), OMR_REGS__CQ_CMD__BUSY_bm);
}

int omr_cq_poll(struct omr_dev *dev, struct omr_cq *cq, struct omr_cqe *cqe)
{
    uint8_t buf[CQE_BYTES];
    uint32_t size = 1u << cq->log;
    uint64_t addr = cq->base + CQE_BYTES * ((uint32_t)cq->ci & (size - 1u));
    unsigned owner_expected = ((cq->ci >> cq->log) & 1u) ? 0u : 1u;

    dev->mem_read(dev->ctx, addr, buf, sizeof(buf));
    if ((buf[CQE_OWNER_BYTE] & 1u) != owner_expected) {
        return OMR_EMPTY;
    }
    cqe->wr_id = get_le(buf, 0, 8);
    cqe->byte_len = (uint32_t)get_le(buf, 8, 4);
    cqe->imm = (uint32_t)get_le(buf, 12, 4);
    cqe->qpn = (uint32_t)get_le(buf, 16, 3);
    cqe->opcode = buf[19];
    cqe->status = buf[20];
    cqe->flags = buf[21];
    cqe->wqe_idx = (uint16_t)get_le(buf, 22, 2);
    cq->ci = (uint16_t)(cq->ci + 1u);
    dev->reg_write(dev->ctx, REG(CQ_CI_DB),
                   ((uint32_t)cq->cqn << OMR_REGS__CQ_CI_DB__CQN_bp) | cq->ci);
    return OMR_OK;
}

int omr_cq_read_pi(struct omr_dev *dev, uint32_t cqn, uint16_t *pi)
{
    if (cqn >= dev->num_cq) {
        return OMR_ERR_ARG;
    }
    if (wait_clear(dev, REG(CQ_CMD), OMR_REGS__CQ_CMD__BUSY_bm) != OMR_OK) {
        return OMR_ERR_TIMEOUT;
    }
    dev->reg_write(dev->ctx, REG(CQ_CMD), cqn | (CQ_OP_READ << OMR_REGS__CQ_CMD__OP_bp));
    if (wait_clear(dev, REG(CQ_CMD), OMR_REGS__CQ_CMD__BUSY_bm) != OMR_OK) {
        return OMR_ERR_TIMEOUT;
    }
    *pi = (uint16_t)(dev->reg_read(dev->ctx, REG(CQ_PI)) & OMR_REGS__CQ_PI__PI_bm);
    return OMR_OK;
}
