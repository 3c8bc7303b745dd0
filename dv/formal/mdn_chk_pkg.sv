// Checker definitions

package mdn_chk_pkg;

  import mdn_pkg::*;

  // Tell whether an L2P entry points at a page
  function automatic logic is_mapped(l2p_entry_t entry);
    return (entry != L2pUnmapped) && (entry != L2pLost);
  endfunction

  // Reduce an update to the valid-count change that the map cache sends
  function automatic vc_change_t change_of(l2p_entry_t old_entry, l2p_entry_t new_entry);
    vc_change_t change;
    change.old_mapped = is_mapped(old_entry);
    change.old_sb = old_entry.block;
    change.new_mapped = is_mapped(new_entry);
    change.new_sb = new_entry.block;
    return change;
  endfunction

endpackage
