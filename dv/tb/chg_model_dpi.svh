// ============================================================================
// chg_model_dpi.svh : imports of the C reference model
// ============================================================================

// Included in the testbench module.

// ----------------------------------------------------------------------------
// Life cycle
// ----------------------------------------------------------------------------

import "DPI-C" function chandle chg_model_new(input int lanes, input int width, input int coef_w);
import "DPI-C" function void    chg_model_free(input chandle model);

// asynchronous reset asserted, every register and the reset synchronizer cleared
import "DPI-C" function void    chg_model_reset(input chandle model);

// ----------------------------------------------------------------------------
// One rising edge
// ----------------------------------------------------------------------------

// The inputs are the port values at the edge, rst_n included, because the
// model holds its own reset synchronizer.
import "DPI-C" function void    chg_model_step(input chandle model, input int rst_n,
                                               input int adc_valid, input int adc_data[16],
                                               input int adc_ovr,
                                               input int psel, input int penable, input int pwrite,
                                               input int paddr, input int pwdata, input int pstrb);

// outputs after the last step, driven during the following cycle
import "DPI-C" function void    chg_model_outputs(input chandle model,
                                                  output int tvalid, output int tdata[16],
                                                  output int tuser,
                                                  output int prdata, output int pready,
                                                  output int pslverr, output int irq);

// ----------------------------------------------------------------------------
// State after the last step
// ----------------------------------------------------------------------------

// bank 0 active, 1 shadow, 2 last good; field 0 K, 1 G, 2 S, 3 B; sign-extended
import "DPI-C" function int     chg_model_bank(input chandle model, input int bank, input int lane,
                                               input int field);

// stat 0 mean, 1 power, 2 pair, 3 lag, 4 alt (per lane); 5 near_sum,
// 6 wide_sum, 7 clip_count, 8 sat_count, 9 aborted, 10 enabled, 11 block_log2
import "DPI-C" function longint chg_model_snap(input chandle model, input int stat, input int lane);

// the cycle in which a new snapshot is first visible
import "DPI-C" function int     chg_model_snap_valid(input chandle model);

// a swap landed at the last step
import "DPI-C" function int     chg_model_swap_done(input chandle model);

// 0 seq_busy, 1 swap_pending, 2 engine_owns, 3 gear, 4 armed, 5 block_enabled,
// 6 block_log2 of the current block, 7 word index within the current block
import "DPI-C" function int     chg_model_state(input chandle model, input int what);
