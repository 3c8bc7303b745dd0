// Checker definitions

package mdn_chk_pkg;

  import mdn_pkg::*;

  // Tell whether an L2P entry points at a page
  function automatic logic is_mapped(l2p_entry_t entry);
    return (entry != L2pUnmapped) && (entry != L2pLost);
  endfunction

endpackage
