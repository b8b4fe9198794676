// ============================================================================
// nb_tb_mem.svh : physical memory image and page map
// ============================================================================

// ----------------------------------------------------------------------------
// Sparse byte image
// ----------------------------------------------------------------------------
class nb_tb_mem;

  byte unsigned image[bit [`NB_PA_W-1:0]];

  // Untouched bytes read a hash of their address, so two images agree
  // without being filled.
  static function byte unsigned initial_byte(bit [`NB_PA_W-1:0] address);
    bit [63:0] hash;
    hash = {16'h0, address} * 64'h9E37_79B9_7F4A_7C15;
    return hash[47:40] ^ hash[23:16];
  endfunction

  function byte unsigned read(bit [`NB_PA_W-1:0] address);
    if (image.exists(address)) return image[address];
    return initial_byte(address);
  endfunction

  function void write(bit [`NB_PA_W-1:0] address, byte unsigned value);
    image[address] = value;
  endfunction

  function void copy(nb_tb_mem source);
    image.delete();
    foreach (source.image[a]) image[a] = source.image[a];
  endfunction

  // Mismatching bytes, the first few printed
  function int compare(nb_tb_mem expected, string name);
    int errors;
    bit [`NB_PA_W-1:0] keys[$];
    errors = 0;
    foreach (image[a]) keys.push_back(a);
    foreach (expected.image[a]) if (!image.exists(a)) keys.push_back(a);
    foreach (keys[i]) begin
      if (read(keys[i]) != expected.read(keys[i])) begin
        if (errors < 8)
          $display("%s: byte at PA %h is %h, expected %h", name, keys[i],
                   read(keys[i]), expected.read(keys[i]));
        errors++;
      end
    end
    return errors;
  endfunction

endclass

// ----------------------------------------------------------------------------
// Page map shared by the DTLB model and the reference
// ----------------------------------------------------------------------------
class nb_tb_page;
  bit [`NB_PA_W-13:0] ppn;
  bit                 io;
  bit [1:0]           fault;
endclass

class nb_tb_pagemap;

  nb_tb_page pages[bit [51:0]];

  function void map(bit [51:0] vpn, bit [`NB_PA_W-13:0] ppn, bit io, bit [1:0] fault);
    nb_tb_page page;
    page       = new();
    page.ppn   = ppn;
    page.io    = io;
    page.fault = fault;
    pages[vpn] = page;
  endfunction

  static function bit canonical(bit [63:0] vaddr);
    return (vaddr[63:47] == '0) || (vaddr[63:47] == '1);
  endfunction

  // Unmapped pages read as page faults
  function void translate(bit [63:0] vaddr, output bit [`NB_PA_W-1:0] paddr, output bit io,
                          output bit [1:0] fault);
    paddr = '0;
    io    = 1'b0;
    fault = `NB_TLB_PAGE;
    if (pages.exists(vaddr[63:12])) begin
      paddr = {pages[vaddr[63:12]].ppn, vaddr[11:0]};
      io    = pages[vaddr[63:12]].io;
      fault = pages[vaddr[63:12]].fault;
    end
  endfunction

  // Set index of the address check's granule table for the page's first granule. The index is
  // linear in the granule address, so a granule's index is this value XOR the fold of its offset.
  static function bit [`NB_TB_GRAN_SET_W-1:0] fold(bit [`NB_PA_W-13:0] ppn);
    bit [`NB_GRAN_W-1:0] granule;
    fold    = '0;
    granule = {ppn, {(`NB_PAGE_OFF_W - 3){1'b0}}};
    for (int j = 0; j < `NB_GRAN_W; j++) fold[j % `NB_TB_GRAN_SET_W] ^= granule[j];
  endfunction

  // Low page-number bits whose flip changes the fold by the value given and nothing else
  static function bit [`NB_PA_W-13:0] unfold(bit [`NB_TB_GRAN_SET_W-1:0] change);
    unfold = '0;
    for (int k = 0; k < `NB_TB_GRAN_SET_W; k++)
      unfold[k] = change[(k + `NB_PAGE_OFF_W - 3) % `NB_TB_GRAN_SET_W];
  endfunction

endclass
