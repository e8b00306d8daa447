// Setup and register checks of the ECC tests

localparam int unsigned Slots = 32;
localparam int unsigned ReadyQueuePages = 16;
localparam bit [31:0] EccCauses = 32'h98;

typedef int index_queue_t[$];
typedef bit [12:0] page_queue_t[$];

tb_param_set_t set;
int unsigned corrected;
int unsigned uncorrectable;
int unsigned stranded;

function automatic tb_time_t slice_start(int k);
  return env.model.slice_start(k);
endfunction

// Indexes of the model's hits of one link in slice k, in sending order
function automatic index_queue_t link_hits(int k, int unsigned link);
  index_queue_t result;
  if (env.model.slice_hits.exists(k))
    for (int j = 0; j < env.model.slice_hits[k].size(); j++)
    if (env.model.hits[env.model.slice_hits[k][j]].link == link)
      result.push_back(env.model.slice_hits[k][j]);
  return result;
endfunction

// Return each page written in the first data column since mark, once
function automatic page_queue_t pages_written_since(int mark);
  page_queue_t pages;
  for (int i = mark; i < bw_adm_ram::page_writes.size(); i++) begin
    bit seen;
    seen = 0;
    foreach (pages[j]) if (pages[j] == bw_adm_ram::page_writes[i]) seen = 1;
    if (!seen) pages.push_back(bw_adm_ram::page_writes[i]);
  end
  return pages;
endfunction

function automatic void check_probes();
  bw_report::check(bw_adm_ram::probes == 64, $sformatf(
                   "%0d page RAM probes bound, expected 64", bw_adm_ram::probes));
  bw_report::check(bw_chain_ram::probes == 6, $sformatf(
                   "%0d chain RAM probes bound, expected 6", bw_chain_ram::probes));
endfunction

// Stage links 5 and 9 with steady hits, sent only while a test lets a link speak, and idles
function automatic void stage_two_links();
  set = tb_default_set();
  set.window = 2;
  set.link_mask = 24'h00_0220;
  env.set_traffic(24'h00_0220, 1.0, 1.0, 0.0, 1.0, 2);
endfunction

// Enable the ECC interrupt causes, start the run and silence both links
task automatic start_two_links(tb_time_t start_time);
  env.rc.write(bw_adm_reg::IrqEnable, EccCauses);
  env.start_run(set, start_time, FirstId);
  env.fe[5].quiet = 1;
  env.fe[9].quiet = 1;
endtask

// Compare the ECC registers and causes, then clear the causes
task automatic check_registers(string label, int unsigned lost, bit [12:0] page, bit [31:0] causes,
                               int unsigned extra = 0);
  bit [31:0] value;
  bit [31:0] status;
  bit [31:0] pending;
  env.rc.read(bw_adm_reg::EccCorrected, value);
  bw_report::check(
      value >= corrected && value <= corrected + extra, $sformatf(
      "%s: ECC_CORRECTED %0d, expected %0d to %0d", label, value, corrected, corrected + extra));
  env.rc.read(bw_adm_reg::EccUncorrectable, value);
  bw_report::check(value == uncorrectable, $sformatf(
                   "%s: ECC_UNCORRECTABLE %0d, expected %0d", label, value, uncorrectable));
  env.rc.read(bw_adm_reg::EccLastPage, value);
  bw_report::check(value == {1'b1, 18'h0, page}, $sformatf(
                   "%s: ECC_LAST_PAGE %08h, expected page %0d", label, value, page));
  env.rc.read(bw_adm_reg::PagesLost, value);
  bw_report::check(value == lost, $sformatf("%s: PAGES_LOST %0d, expected %0d", label, value, lost
                   ));
  env.rc.read(bw_adm_reg::IrqStatus, status);
  bw_report::check((status & EccCauses) == causes, $sformatf(
                   "%s: IRQ_STATUS %08h, expected ECC causes %03h", label, status, causes));
  env.rc.read(bw_adm_reg::IrqPending, pending);
  bw_report::check(pending == (status & EccCauses), $sformatf(
                   "%s: IRQ_PENDING %08h with IRQ_STATUS %08h", label, pending, status));
  env.wait_cycles(40);
  bw_report::check(harness.apb.irq == (pending != 0), $sformatf(
                   "%s: irq is %0d", label, harness.apb.irq));
  env.rc.write(bw_adm_reg::IrqStatus, EccCauses);
  $display("[%0d] %s: %s: corrected %0d, uncorrectable %0d, lost %0d checked", env.clock.cycle,
           env.name, label, corrected, uncorrectable, lost);
endtask
