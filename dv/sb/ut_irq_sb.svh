// ut_irq_sb: scoreboard of the interrupts of each channel. An MSI write must go to the
// channel's MSI address with its data word, only when MSI is enabled, and only after the B
// of the record that completes its coalescing group (IRQ-flagged records counted against
// the coalescing count). At the end, with coalescing by count only and strict
// expectations, the number of MSI writes must be the model's.
class ut_irq_sb;
  ut_model     model;
  int          msi_seen     [ut_cfg_pkg::NUM_CH];
  ut_axi_burst irq_rec_burst[ut_cfg_pkg::NUM_CH] [$];  // bursts of IRQ-flagged records

  function new(ut_model model);
    this.model = model;
  endfunction

  function void irq_record(int c, ut_axi_burst b);
    irq_rec_burst[c].push_back(b);
  endfunction

  function void msi(int c, bit [31:0] data, ut_axi_burst b);
    ut_model_chan m;
    int           covers;
    m = model.ch[c];
    msi_seen[c]++;
    if (!m.msi_en) begin
      ut_dv_report::error($sformatf("irq: ch%0d MSI write with MSI disabled", c));
      return;
    end
    if (data != m.msi_data) begin
      ut_dv_report::error($sformatf(
                          "irq: ch%0d MSI data 0x%08h, expected 0x%08h", c, data, m.msi_data));
    end
    if (m.coal_timer == 0 && m.coal_count > 0) begin
      covers = msi_seen[c] * m.coal_count;
      if (irq_rec_burst[c].size() < covers) begin
        ut_dv_report::error(
            $sformatf("irq: ch%0d MSI %0d before %0d IRQ-flagged records", c, msi_seen[c], covers));
      end else if (irq_rec_burst[c][covers - 1].done_cycle == 0 ||
                   irq_rec_burst[c][covers - 1].done_cycle >= b.valid_cycle) begin
        ut_dv_report::error(
            $sformatf("irq: ch%0d MSI %0d before the B of the records it covers", c, msi_seen[c]));
      end
    end
  endfunction

  function void flush(int c);
    msi_seen[c] = 0;
    irq_rec_burst[c].delete();
  endfunction

  function void end_check(int c);
    ut_model_chan m;
    m = model.ch[c];
    if (m.msi_en && m.coal_timer == 0 && m.mode == UT_EXP_STRICT &&
        msi_seen[c] != m.msi_expected) begin
      ut_dv_report::error(
          $sformatf("irq: ch%0d %0d MSI writes, expected %0d", c, msi_seen[c], m.msi_expected));
    end
  endfunction
endclass
