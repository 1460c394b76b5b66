#ifndef EGB_APB_DRIVER_H
#define EGB_APB_DRIVER_H

#include <cstdint>
#include <deque>
#include <functional>

namespace egb {

// apb4 requester; the harness samples before the rising edge and drives after it
class ApbDriver {
 public:
  struct Port {
    uint8_t* psel;
    uint8_t* penable;
    uint8_t* pwrite;
    uint16_t* paddr;
    uint32_t* pwdata;
    uint8_t* pstrb;
    uint8_t* pprot;
    const uint32_t* prdata;
    const uint8_t* pready;
    const uint8_t* pslverr;
  };

  struct Transfer {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t strb = 0xF;
    uint32_t prot = 0;
    uint64_t id = 0;
    uint32_t tag = 0;
    // filled on completion
    bool done = false;
    bool error = false;
    uint32_t rdata = 0;
    uint64_t wait_cycles = 0;
  };

  explicit ApbDriver(const Port& port) : port_(port) { idle(); }

  // queue a transfer; the returned id is used with result()
  uint64_t post(bool write, uint32_t addr, uint32_t data = 0,
                uint32_t strb = 0xF, uint32_t tag = 0) {
    Transfer transfer;
    transfer.id = posted_;
    transfer.tag = tag;
    transfer.write = write;
    transfer.addr = addr;
    transfer.data = data;
    transfer.strb = strb;
    queue_.push_back(transfer);
    return posted_++;
  }

  bool busy() const { return active_ || !queue_.empty(); }
  uint64_t completed() const { return completed_; }
  const Transfer& last() const { return last_; }

  // drop everything queued, for a reset
  void flush() {
    queue_.clear();
    active_ = false;
    completed_ = posted_;
    idle();
  }

  // idle cycles inserted between transfers
  void set_gap(unsigned cycles) { gap_ = cycles; }

  void before_edge() {
    if (!active_ || !access_) return;
    current_.wait_cycles++;
    if (*port_.pready) {
      current_.done = true;
      current_.error = *port_.pslverr != 0;
      current_.rdata = *port_.prdata;
      finish_ = true;
    }
  }

  void after_edge() {
    if (finish_) {
      finish_ = false;
      active_ = false;
      access_ = false;
      last_ = current_;
      completed_++;
      if (on_done) on_done(last_);
      gap_left_ = gap_;
      idle();
    } else if (active_ && !access_) {
      access_ = true;
      *port_.penable = 1;
      return;
    }
    if (active_) return;
    if (gap_left_ > 0) {
      gap_left_--;
      return;
    }
    if (queue_.empty()) return;
    current_ = queue_.front();
    queue_.pop_front();
    active_ = true;
    access_ = false;
    *port_.psel = 1;
    *port_.penable = 0;
    *port_.pwrite = current_.write;
    *port_.paddr = static_cast<uint16_t>(current_.addr);
    *port_.pwdata = current_.write ? current_.data : 0;
    *port_.pstrb = current_.write ? static_cast<uint8_t>(current_.strb) : 0;
    *port_.pprot = static_cast<uint8_t>(current_.prot);
  }

  std::function<void(const Transfer&)> on_done;

 private:
  void idle() {
    *port_.psel = 0;
    *port_.penable = 0;
    *port_.pwrite = 0;
    *port_.paddr = 0;
    *port_.pwdata = 0;
    *port_.pstrb = 0;
    *port_.pprot = 0;
  }

  Port port_;
  std::deque<Transfer> queue_;
  Transfer current_;
  Transfer last_;
  bool active_ = false;
  bool access_ = false;
  bool finish_ = false;
  unsigned gap_ = 0;
  unsigned gap_left_ = 0;
  uint64_t posted_ = 0;
  uint64_t completed_ = 0;
};

}  // namespace egb

#endif
