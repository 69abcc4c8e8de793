// ============================================================================
// mbp_tb_hooks.svh  Hook files of the top-level testbench
// ============================================================================

// Every hook file sits in a generate block named after it, so the names of
// one file never meet those of another
if (1) begin : top_axil_regs
  `include "top_axil_regs.svh"
end
if (1) begin : top_core_reset
  `include "top_core_reset.svh"
end
if (1) begin : top_dma_abort
  `include "top_dma_abort.svh"
end
if (1) begin : top_dma_edges
  `include "top_dma_edges.svh"
end
if (1) begin : top_dma_errors
  `include "top_dma_errors.svh"
end
if (1) begin : top_dma_lists
  `include "top_dma_lists.svh"
end
if (1) begin : top_hard_reset
  `include "top_hard_reset.svh"
end
if (1) begin : top_fe4_hard_guard
  `include "top_fe4_hard_guard.svh"
end
if (1) begin : top_fe4_hard_reset
  `include "top_fe4_hard_reset.svh"
end
if (1) begin : top_hard_reset_req
  `include "top_hard_reset_req.svh"
end
if (1) begin : top_irq_bell
  `include "top_irq_bell.svh"
end
if (1) begin : top_irq_host
  `include "top_irq_host.svh"
end
if (1) begin : top_irq_wfi
  `include "top_irq_wfi.svh"
end
if (1) begin : top_demap_reset
  `include "top_demap_reset.svh"
end
if (1) begin : top_mac_core_reset
  `include "top_mac_core_reset.svh"
end
if (1) begin : top_own_collide
  `include "top_own_collide.svh"
end
if (1) begin : top_xbar_take
  `include "top_xbar_take.svh"
end

// ============================================================================
// Dispatch by the name of +hooks
// ============================================================================

// Each step has a task of its own and a single call site, because the
// coverage simulator copies a called task into every caller
task automatic listed_hook_configure();
  case (hooks_name)
    "top_axil_regs":      top_axil_regs.hook_configure();
    "top_core_reset":     top_core_reset.hook_configure();
    "top_dma_abort":      top_dma_abort.hook_configure();
    "top_dma_edges":      top_dma_edges.hook_configure();
    "top_dma_errors":     top_dma_errors.hook_configure();
    "top_dma_lists":      top_dma_lists.hook_configure();
    "top_demap_reset":    top_demap_reset.hook_configure();
    "top_hard_reset":     top_hard_reset.hook_configure();
    "top_fe4_hard_guard": top_fe4_hard_guard.hook_configure();
    "top_fe4_hard_reset": top_fe4_hard_reset.hook_configure();
    "top_hard_reset_req": top_hard_reset_req.hook_configure();
    "top_irq_bell":       top_irq_bell.hook_configure();
    "top_irq_host":       top_irq_host.hook_configure();
    "top_irq_wfi":        top_irq_wfi.hook_configure();
    "top_mac_core_reset": top_mac_core_reset.hook_configure();
    "top_own_collide":    top_own_collide.hook_configure();
    "top_xbar_take":      top_xbar_take.hook_configure();
    default:              unknown_hooks();
  endcase
endtask

task automatic listed_hook_before_release();
  case (hooks_name)
    "top_axil_regs":      top_axil_regs.hook_before_release();
    "top_core_reset":     top_core_reset.hook_before_release();
    "top_dma_abort":      top_dma_abort.hook_before_release();
    "top_dma_edges":      top_dma_edges.hook_before_release();
    "top_dma_errors":     top_dma_errors.hook_before_release();
    "top_dma_lists":      top_dma_lists.hook_before_release();
    "top_demap_reset":    top_demap_reset.hook_before_release();
    "top_hard_reset":     top_hard_reset.hook_before_release();
    "top_fe4_hard_guard": top_fe4_hard_guard.hook_before_release();
    "top_fe4_hard_reset": top_fe4_hard_reset.hook_before_release();
    "top_hard_reset_req": top_hard_reset_req.hook_before_release();
    "top_irq_bell":       top_irq_bell.hook_before_release();
    "top_irq_host":       top_irq_host.hook_before_release();
    "top_irq_wfi":        top_irq_wfi.hook_before_release();
    "top_mac_core_reset": top_mac_core_reset.hook_before_release();
    "top_own_collide":    top_own_collide.hook_before_release();
    "top_xbar_take":      top_xbar_take.hook_before_release();
    default:              unknown_hooks();
  endcase
endtask

task automatic listed_hook_running();
  case (hooks_name)
    "top_axil_regs":      top_axil_regs.hook_running();
    "top_core_reset":     top_core_reset.hook_running();
    "top_dma_abort":      top_dma_abort.hook_running();
    "top_dma_edges":      top_dma_edges.hook_running();
    "top_dma_errors":     top_dma_errors.hook_running();
    "top_dma_lists":      top_dma_lists.hook_running();
    "top_demap_reset":    top_demap_reset.hook_running();
    "top_hard_reset":     top_hard_reset.hook_running();
    "top_fe4_hard_guard": top_fe4_hard_guard.hook_running();
    "top_fe4_hard_reset": top_fe4_hard_reset.hook_running();
    "top_hard_reset_req": top_hard_reset_req.hook_running();
    "top_irq_bell":       top_irq_bell.hook_running();
    "top_irq_host":       top_irq_host.hook_running();
    "top_irq_wfi":        top_irq_wfi.hook_running();
    "top_mac_core_reset": top_mac_core_reset.hook_running();
    "top_own_collide":    top_own_collide.hook_running();
    "top_xbar_take":      top_xbar_take.hook_running();
    default:              unknown_hooks();
  endcase
endtask

task automatic listed_hook_after_end();
  case (hooks_name)
    "top_axil_regs":      top_axil_regs.hook_after_end();
    "top_core_reset":     top_core_reset.hook_after_end();
    "top_dma_abort":      top_dma_abort.hook_after_end();
    "top_dma_edges":      top_dma_edges.hook_after_end();
    "top_dma_errors":     top_dma_errors.hook_after_end();
    "top_dma_lists":      top_dma_lists.hook_after_end();
    "top_demap_reset":    top_demap_reset.hook_after_end();
    "top_hard_reset":     top_hard_reset.hook_after_end();
    "top_fe4_hard_guard": top_fe4_hard_guard.hook_after_end();
    "top_fe4_hard_reset": top_fe4_hard_reset.hook_after_end();
    "top_hard_reset_req": top_hard_reset_req.hook_after_end();
    "top_irq_bell":       top_irq_bell.hook_after_end();
    "top_irq_host":       top_irq_host.hook_after_end();
    "top_irq_wfi":        top_irq_wfi.hook_after_end();
    "top_mac_core_reset": top_mac_core_reset.hook_after_end();
    "top_own_collide":    top_own_collide.hook_after_end();
    "top_xbar_take":      top_xbar_take.hook_after_end();
    default:              unknown_hooks();
  endcase
endtask
