// ============================================================================
// chg_iqc_model_dpi.svh : imports of the I/Q corrector C model
// ============================================================================

// Included in the testbench module.

localparam int MODEL_SAMPLES = 8;

import "DPI-C" function chandle chg_iqc_dpi_new(input int samples, input int width, input int taps,
                                                input int coef_w);
import "DPI-C" function void    chg_iqc_dpi_free(input chandle model);

// every register to its reset value, the next cycle is the first after reset
import "DPI-C" function void    chg_iqc_dpi_reset(input chandle model);

// register as read in the current cycle, returns the access error
import "DPI-C" function int     chg_iqc_dpi_read(input chandle model, input int addr,
                                                 output int data);

// outputs of the current cycle, then the edge that ends it; returns pslverr
import "DPI-C" function int     chg_iqc_dpi_cycle(input chandle model, input int valid,
                                                  input int in_i[MODEL_SAMPLES],
                                                  input int in_q[MODEL_SAMPLES], input int ovr,
                                                  input int apb_active, input int apb_write,
                                                  input int apb_addr, input int apb_wdata,
                                                  input int apb_strb, output int out_valid,
                                                  output int out_i[MODEL_SAMPLES],
                                                  output int out_q[MODEL_SAMPLES],
                                                  output int out_user, output int irq);
