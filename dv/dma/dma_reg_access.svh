// dma_reg_access: one 32-bit access to the DMA page, whoever carries it: the unit bench's
// register driver or the host on the slave port at the top level. src is the register-bus
// requester (its staging registers; the top level's host is always the slave-port path).
// dma_regs builds the register map on it.
virtual class dma_reg_access;
  // err: the target answered with an error; aborted: a reset ended the access
  pure virtual task access(logic [3:0] src, logic [11:0] offset, bit we, logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err, output bit aborted);
endclass
