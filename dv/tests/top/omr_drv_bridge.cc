// omr_drv_bridge: runs the shipped firmware driver (sw/omr_driver.c) inside the top-level
// testbench through DPI-C. Each driver call starts on a worker thread; every register or DRAM
// access the driver makes becomes a request that the simulation serves (omr_drv_wait returns it,
// the test performs it as an AXI4-Lite transaction or a memory backdoor access and answers with
// omr_drv_reply), while the worker waits for the answer. The two sides run strictly in turn, so
// the run is deterministic. Instance 0 is A, 1 is B; each has its own struct omr_dev and the
// driver's send queue, receive queue and CQ records.
// Requests: kind 1 register read, 2 register write, 3 memory read, 4 memory write (len 1 to 8
// bytes, little-endian in data), 0 the call returned (its return code is omr_drv_wait's value).
#include <condition_variable>
#include <cstdint>
#include <cstring>
#include <functional>
#include <map>
#include <mutex>
#include <thread>
#include <vector>

#include "../../../sw/omr_driver.h"

namespace {

enum Kind { K_DONE = 0, K_REG_RD = 1, K_REG_WR = 2, K_MEM_RD = 3, K_MEM_WR = 4 };

struct Request {
    int kind;
    int inst;
    uint64_t addr;
    uint64_t data;
    int len;
};

struct Instance {
    int id;
    struct omr_dev dev;
    std::map<uint32_t, struct omr_sq> sq;
    std::map<uint32_t, struct omr_rq> rq;
    std::map<uint32_t, struct omr_cq> cq;
    std::vector<struct omr_sge> sges;  // SGEs of the next post
    struct omr_cqe cqe;               // the latest polled CQE
};

std::mutex mu;
std::condition_variable cv;
Request req;
bool req_valid = false;
bool rsp_valid = false;
uint64_t rsp = 0;
int job_rc = 0;
bool job_running = false;
std::thread worker;
Instance insts[2];

// Worker side: post one request and wait for the simulation's answer
uint64_t access(int kind, int inst, uint64_t addr, uint64_t data, int len)
{
    std::unique_lock<std::mutex> lk(mu);
    req = Request{kind, inst, addr, data, len};
    req_valid = true;
    rsp_valid = false;
    cv.notify_all();
    cv.wait(lk, [] { return rsp_valid; });
    rsp_valid = false;
    return rsp;
}

int inst_of(void *ctx) { return static_cast<Instance *>(ctx)->id; }

uint32_t reg_read(void *ctx, uint32_t offset)
{
    return static_cast<uint32_t>(access(K_REG_RD, inst_of(ctx), offset, 0, 4));
}

void reg_write(void *ctx, uint32_t offset, uint32_t value)
{
    access(K_REG_WR, inst_of(ctx), offset, value, 4);
}

void mem_write(void *ctx, uint64_t addr, const void *buf, size_t len)
{
    const uint8_t *b = static_cast<const uint8_t *>(buf);
    for (size_t o = 0; o < len; o += 8) {
        int n = static_cast<int>(len - o < 8 ? len - o : 8);
        uint64_t v = 0;
        for (int i = 0; i < n; i++) v |= static_cast<uint64_t>(b[o + i]) << (8 * i);
        access(K_MEM_WR, inst_of(ctx), addr + o, v, n);
    }
}

void mem_read(void *ctx, uint64_t addr, void *buf, size_t len)
{
    uint8_t *b = static_cast<uint8_t *>(buf);
    for (size_t o = 0; o < len; o += 8) {
        int n = static_cast<int>(len - o < 8 ? len - o : 8);
        uint64_t v = access(K_MEM_RD, inst_of(ctx), addr + o, 0, n);
        for (int i = 0; i < n; i++) b[o + i] = static_cast<uint8_t>(v >> (8 * i));
    }
}

// Start fn on the worker thread; 0 when started, -1 when a call is still running
int start(std::function<int()> fn)
{
    if (job_running) return -1;
    if (worker.joinable()) worker.join();
    job_running = true;
    worker = std::thread([fn] {
        int rc = fn();
        std::unique_lock<std::mutex> lk(mu);
        job_rc = rc;
        req = Request{K_DONE, 0, 0, 0, 0};
        req_valid = true;
        cv.notify_all();
    });
    return 0;
}

Instance *inst_ptr(int inst) { return (inst == 0 || inst == 1) ? &insts[inst] : nullptr; }

}  // namespace

extern "C" {

// Simulation side: wait for the worker's next request; returns the call's return code when
// kind is 0 (the call finished), 0 otherwise.
int omr_drv_wait(int *kind, int *inst, long long *addr, long long *data, int *len)
{
    std::unique_lock<std::mutex> lk(mu);
    cv.wait(lk, [] { return req_valid; });
    req_valid = false;
    *kind = req.kind;
    *inst = req.inst;
    *addr = static_cast<long long>(req.addr);
    *data = static_cast<long long>(req.data);
    *len = req.len;
    if (req.kind != K_DONE) return 0;
    lk.unlock();
    worker.join();
    job_running = false;
    return job_rc;
}

void omr_drv_reply(long long value)
{
    std::lock_guard<std::mutex> lk(mu);
    rsp = static_cast<uint64_t>(value);
    rsp_valid = true;
    cv.notify_all();
}

int omr_drv_init(int inst, long long src_mac, int src_ip, int udp_port, long long ctx_base,
                 int poll_limit)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr) return -1;
    p->id = inst;
    std::memset(&p->dev, 0, sizeof(p->dev));
    p->dev.ctx = p;
    p->dev.reg_read = reg_read;
    p->dev.reg_write = reg_write;
    p->dev.mem_write = mem_write;
    p->dev.mem_read = mem_read;
    p->dev.poll_limit = static_cast<uint32_t>(poll_limit);
    p->sq.clear();
    p->rq.clear();
    p->cq.clear();
    p->sges.clear();
    struct omr_init_cfg cfg;
    cfg.src_mac = static_cast<uint64_t>(src_mac);
    cfg.src_ip = static_cast<uint32_t>(src_ip);
    cfg.udp_port = static_cast<uint16_t>(udp_port);
    cfg.ctx_base = static_cast<uint64_t>(ctx_base);
    return start([p, cfg] { return omr_init(&p->dev, &cfg); });
}

int omr_drv_num_qp(int inst)
{
    Instance *p = inst_ptr(inst);
    return p == nullptr ? -1 : static_cast<int>(p->dev.num_qp);
}

int omr_drv_cq_create(int inst, int cqn, long long base, int log, int vector, int irq_en)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr) return -1;
    struct omr_cq &c = p->cq[static_cast<uint32_t>(cqn)];
    c.cqn = static_cast<uint32_t>(cqn);
    c.base = static_cast<uint64_t>(base);
    c.log = static_cast<uint8_t>(log);
    c.ci = 0;
    struct omr_cq *cp = &c;
    return start([p, cp, vector, irq_en] {
        return omr_cq_create(&p->dev, cp, static_cast<uint8_t>(vector), irq_en);
    });
}

int omr_drv_qp_create(int inst, int qpn, int svc_class, int retx_mode, int mtu_code, int burst,
                      int retry_limit, int rnr_limit, int timeout, int min_rnr, long long dmac,
                      int sport, int dip, int rqpn, long long sq_base, int sq_log,
                      long long rq_base, int rq_log, int send_cq, int recv_cq, int start_psn,
                      int peer_psn)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr) return -1;
    struct omr_qp_attr a;
    std::memset(&a, 0, sizeof(a));
    a.qpn = static_cast<uint32_t>(qpn);
    a.svc_class = static_cast<uint8_t>(svc_class);
    a.retx_mode = static_cast<uint8_t>(retx_mode);
    a.mtu_code = static_cast<uint8_t>(mtu_code);
    a.burst = static_cast<uint8_t>(burst);
    a.retry_limit = static_cast<uint8_t>(retry_limit);
    a.rnr_limit = static_cast<uint8_t>(rnr_limit);
    a.timeout = static_cast<uint8_t>(timeout);
    a.min_rnr = static_cast<uint8_t>(min_rnr);
    a.dmac = static_cast<uint64_t>(dmac);
    a.sport = static_cast<uint16_t>(sport);
    a.dip = static_cast<uint32_t>(dip);
    a.rqpn = static_cast<uint32_t>(rqpn);
    a.sq_base = static_cast<uint64_t>(sq_base);
    a.sq_log = static_cast<uint8_t>(sq_log);
    a.rq_base = static_cast<uint64_t>(rq_base);
    a.rq_log = static_cast<uint8_t>(rq_log);
    a.send_cq = static_cast<uint16_t>(send_cq);
    a.recv_cq = static_cast<uint16_t>(recv_cq);
    a.start_psn = static_cast<uint32_t>(start_psn) & 0xFFFFFFu;
    a.peer_psn = static_cast<uint32_t>(peer_psn) & 0xFFFFFFu;
    struct omr_sq *sp = &p->sq[a.qpn];
    struct omr_rq &r = p->rq[a.qpn];
    r.qpn = a.qpn;
    r.base = a.rq_base;
    r.log = a.rq_log;
    r.pi = 0;
    r.ci = 0;
    return start([p, a, sp] { return omr_qp_create(&p->dev, &a, sp); });
}

// Add one SGE to the next post (send or receive) of inst; immediate, no simulation access
void omr_drv_sge(int inst, long long addr, int len, int lkey)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr) return;
    struct omr_sge s;
    s.addr = static_cast<uint64_t>(addr);
    s.len = static_cast<uint32_t>(len);
    s.lkey = static_cast<uint32_t>(lkey);
    p->sges.push_back(s);
}

int omr_drv_post_send(int inst, int qpn, int opcode, int signaled, int solicited,
                      long long wr_id, long long raddr, int rkey, int imm)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr || p->sq.count(static_cast<uint32_t>(qpn)) == 0) return -1;
    struct omr_sq *sp = &p->sq[static_cast<uint32_t>(qpn)];
    std::vector<struct omr_sge> sges = p->sges;
    p->sges.clear();
    struct omr_send_wr wr;
    std::memset(&wr, 0, sizeof(wr));
    wr.opcode = static_cast<uint8_t>(opcode);
    wr.signaled = static_cast<uint8_t>(signaled);
    wr.solicited = static_cast<uint8_t>(solicited);
    wr.wr_id = static_cast<uint64_t>(wr_id);
    wr.raddr = static_cast<uint64_t>(raddr);
    wr.rkey = static_cast<uint32_t>(rkey);
    wr.imm = static_cast<uint32_t>(imm);
    return start([p, sp, wr, sges]() mutable {
        wr.num_sge = static_cast<uint32_t>(sges.size());
        wr.sge = sges.data();
        return omr_post_send(&p->dev, sp, &wr);
    });
}

int omr_drv_post_recv(int inst, int qpn, long long wr_id)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr || p->rq.count(static_cast<uint32_t>(qpn)) == 0) return -1;
    struct omr_rq *rp = &p->rq[static_cast<uint32_t>(qpn)];
    std::vector<struct omr_sge> sges = p->sges;
    p->sges.clear();
    uint64_t id = static_cast<uint64_t>(wr_id);
    return start([p, rp, id, sges] {
        struct omr_recv_wr wr;
        wr.wr_id = id;
        wr.num_sge = static_cast<uint32_t>(sges.size());
        wr.sge = sges.data();
        return omr_post_recv(&p->dev, rp, &wr);
    });
}

int omr_drv_ring_sq(int inst, int qpn)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr || p->sq.count(static_cast<uint32_t>(qpn)) == 0) return -1;
    struct omr_sq *sp = &p->sq[static_cast<uint32_t>(qpn)];
    return start([p, sp] {
        omr_ring_sq(&p->dev, sp);
        return 0;
    });
}

int omr_drv_ring_rq(int inst, int qpn)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr || p->rq.count(static_cast<uint32_t>(qpn)) == 0) return -1;
    struct omr_rq *rp = &p->rq[static_cast<uint32_t>(qpn)];
    return start([p, rp] {
        omr_ring_rq(&p->dev, rp->qpn, rp->pi);
        return 0;
    });
}

// The driver's producer indices (segments), for the test's own bookkeeping
int omr_drv_sq_pi(int inst, int qpn)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr || p->sq.count(static_cast<uint32_t>(qpn)) == 0) return -1;
    return p->sq[static_cast<uint32_t>(qpn)].pi;
}

int omr_drv_rq_pi(int inst, int qpn)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr || p->rq.count(static_cast<uint32_t>(qpn)) == 0) return -1;
    return p->rq[static_cast<uint32_t>(qpn)].pi;
}

int omr_drv_cq_poll(int inst, int cqn)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr || p->cq.count(static_cast<uint32_t>(cqn)) == 0) return -1;
    struct omr_cq *cp = &p->cq[static_cast<uint32_t>(cqn)];
    return start([p, cp] { return omr_cq_poll(&p->dev, cp, &p->cqe); });
}

// Fields of the latest CQE polled on inst
void omr_drv_cqe(int inst, long long *wr_id, int *byte_len, int *imm, int *qpn, int *opcode,
                 int *status, int *flags, int *wqe_idx)
{
    Instance *p = inst_ptr(inst);
    if (p == nullptr) return;
    *wr_id = static_cast<long long>(p->cqe.wr_id);
    *byte_len = static_cast<int>(p->cqe.byte_len);
    *imm = static_cast<int>(p->cqe.imm);
    *qpn = static_cast<int>(p->cqe.qpn);
    *opcode = p->cqe.opcode;
    *status = p->cqe.status;
    *flags = p->cqe.flags;
    *wqe_idx = p->cqe.wqe_idx;
}

}  // extern "C"
