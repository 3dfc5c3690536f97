module tb_das_regs_header;
  import cfi_das_pkg::*;

  import "DPI-C" function int cfi_das_header_count();
  import "DPI-C" function int unsigned cfi_das_header_value(int index);

  typedef struct {
    string name;
    logic [31:0] value;
  } entry_t;

  function automatic logic [31:0] field(int unsigned lsb, int unsigned width);
    return 32'(((64'(1) << width) - 1) << lsb);
  endfunction

  // the position window's coordinates in the order of the register map
  localparam int unsigned CoordX = 0;
  localparam int unsigned CoordZ = 1;
  localparam int unsigned CoordS = 2;

  initial begin
    entry_t expected[$];
    int errors;

    expected = '{
        '{"ID offset", 32'(RegId)},
        '{"CONTROL offset", 32'(RegControl)},
        '{"STATUS offset", 32'(RegStatus)},
        '{"IRQ_STATUS offset", 32'(RegIrqStatus)},
        '{"IRQ_ENABLE offset", 32'(RegIrqEnable)},
        '{"CHANNELS offset", 32'(RegChannels)},
        '{"SAMPLES offset", 32'(RegSamples)},
        '{"LINES offset", 32'(RegLines)},
        '{"DEPTH offset", 32'(RegDepth)},
        '{"RHO offset", 32'(RegRho)},
        '{"ALPHA offset", 32'(RegAlpha)},
        '{"HALF_WIDTH offset", 32'(RegHalfWidth)},
        '{"SHIFT offset", 32'(RegShift)},
        '{"PAGE offset", 32'(RegPage)},
        '{"MASK_LO offset", 32'(RegMaskLo)},
        '{"MASK_HI offset", 32'(RegMaskHi)},
        '{"FIRINGS_DONE offset", 32'(RegFiringsDone)},
        '{"FIRINGS_DROPPED offset", 32'(RegFiringsDropped)},
        '{"STRAY_BEATS offset", 32'(RegStrayBeats)},
        '{"SATURATED offset", 32'(RegSaturated)},
        '{"LINE_PAGE offset", 32'(RegLinePage)},
        '{"POSITION base", 32'(RegPositionBase)},
        '{"POSITION page stride", 32'(RegPositionPageStride)},
        '{"POSITION channel stride", 32'(RegPositionStride)},
        '{
            "POSITION last word",
            32'(
            RegPositionBase
            ) + 32'(
            RegPositionPageStride
            ) + 32'(
            ChannelsMax - 1
            ) * 32'(
            RegPositionStride
            ) + 32'(
            4 * CoordS
            )
        },
        '{"POSITION x", 32'(CoordX)},
        '{"POSITION z", 32'(CoordZ)},
        '{"POSITION s", 32'(CoordS)},
        '{"POSITION shift", 32'(0)},
        '{"POSITION mask", field(0, CoordW)},
        '{"coordinate fraction bits", 32'(CoordFrac)},
        '{"WINDOW base", 32'(RegWindowBase)},
        '{"WINDOW page stride", 32'(RegWindowPageStride)},
        '{
            "WINDOW last entry",
            32'(RegWindowBase) + 32'(RegWindowPageStride) + 32'(4 * (WindowEntries - 1))
        },
        '{"WINDOW entries", 32'(WindowEntries)},
        '{"WINDOW shift", 32'(0)},
        '{"WINDOW mask", field(0, WindowW)},
        '{"WINDOW fraction bits", 32'(16)},
        '{"LINE base", 32'(RegLineBase)},
        '{"LINE stride", 32'(RegLineStride)},
        '{
            "LINE last word",
            32'(RegLineBase) + 32'(LineEntries - 1) * 32'(RegLineStride) + 32'(4 * (LineFields - 1))
        },
        '{"LINE entries", 32'(LineEntries)},
        '{"LINE fields", 32'(LineFields)},
        '{"LINE wait states", 32'(LineWaitStates)},
        '{"LINE x0", 32'(FieldX0)},
        '{"LINE z0", 32'(FieldZ0)},
        '{"LINE t0", 32'(FieldT0)},
        '{"LINE psi0", 32'(FieldPsi0)},
        '{"LINE a0", 32'(FieldA0)},
        '{"LINE r0", 32'(FieldR0)},
        '{"LINE sx", 32'(FieldSx)},
        '{"LINE sz", 32'(FieldSz)},
        '{"LINE ts", 32'(FieldTs)},
        '{"LINE psi step", 32'(FieldPsiStep)},
        '{"LINE as", 32'(FieldAs)},
        '{"LINE rs", 32'(FieldRs)},
        '{"LINE base mask", field(0, CoordW)},
        '{"LINE step fraction bits", 32'(StepFrac)},
        '{"ID code shift", 32'(IdCodeLsb)},
        '{"ID code mask", field(IdCodeLsb, $bits(BlockCode))},
        '{"ID major shift", 32'(IdMajorLsb)},
        '{"ID major mask", field(IdMajorLsb, $bits(VersionMajor))},
        '{"ID minor shift", 32'(IdMinorLsb)},
        '{"ID minor mask", field(IdMinorLsb, $bits(VersionMinor))},
        '{"ID code", 32'(BlockCode)},
        '{"ID major", 32'(VersionMajor)},
        '{"ID minor", 32'(VersionMinor)},
        '{"ID reset", 32'(BlockId)},
        '{"ID from fields", 32'(BlockId)},
        '{"CONTROL enable shift", 32'(CtrlEnableBit)},
        '{"CONTROL enable mask", field(CtrlEnableBit, 1)},
        '{"CONTROL commit shift", 32'(CtrlCommitBit)},
        '{"CONTROL commit mask", field(CtrlCommitBit, 1)},
        '{"CONTROL reset", 32'(0)},
        '{"STATUS enabled shift", 32'(StatusEnabledBit)},
        '{"STATUS enabled mask", field(StatusEnabledBit, 1)},
        '{"STATUS commit shift", 32'(StatusCommitBit)},
        '{"STATUS commit mask", field(StatusCommitBit, 1)},
        '{"STATUS firing open shift", 32'(StatusFiringOpenBit)},
        '{"STATUS firing open mask", field(StatusFiringOpenBit, 1)},
        '{"STATUS page 0 shift", 32'(StatusPageLsb)},
        '{"STATUS page 0 mask", field(StatusPageLsb, 1)},
        '{"STATUS page 1 shift", 32'(StatusPageLsb + 1)},
        '{"STATUS page 1 mask", field(StatusPageLsb + 1, 1)},
        '{"STATUS busy shift", 32'(StatusBusyBit)},
        '{"STATUS busy mask", field(StatusBusyBit, 1)},
        '{"STATUS reset", 32'(0)},
        '{"IRQ done shift", 32'(IrqDone)},
        '{"IRQ done mask", field(IrqDone, 1)},
        '{"IRQ stopped shift", 32'(IrqStopped)},
        '{"IRQ stopped mask", field(IrqStopped, 1)},
        '{"IRQ dropped shift", 32'(IrqDropped)},
        '{"IRQ dropped mask", field(IrqDropped, 1)},
        '{"IRQ saturated shift", 32'(IrqSaturated)},
        '{"IRQ saturated mask", field(IrqSaturated, 1)},
        '{"IRQ config shift", 32'(IrqConfig)},
        '{"IRQ config mask", field(IrqConfig, 1)},
        '{"IRQ page shift", 32'(IrqPage)},
        '{"IRQ page mask", field(IrqPage, 1)},
        '{"IRQ done line mask", 32'(IrqDoneMask)},
        '{"IRQ error line mask", 32'(IrqErrorMask)},
        '{"IRQ_STATUS reset", 32'(0)},
        '{"IRQ_ENABLE reset", 32'(0)},
        '{"CHANNELS shift", 32'(0)},
        '{"CHANNELS mask", field(0, ChannelsW)},
        '{"channels min", 32'(ChannelsMin)},
        '{"channels max", 32'(ChannelsMax)},
        '{"CHANNELS reset", 32'(CfgReset.channels)},
        '{"SAMPLES shift", 32'(0)},
        '{"SAMPLES mask", field(0, SamplesW)},
        '{"samples min", 32'(SamplesMin)},
        '{"samples max", 32'(SamplesMax)},
        '{"SAMPLES reset", 32'(CfgReset.samples)},
        '{"LINES shift", 32'(0)},
        '{"LINES mask", field(0, LinesW)},
        '{"lines min", 32'(LinesMin)},
        '{"lines max", 32'(LinesMax)},
        '{"LINES reset", 32'(CfgReset.lines)},
        '{"DEPTH shift", 32'(0)},
        '{"DEPTH mask", field(0, DepthW)},
        '{"depth min", 32'(DepthMin)},
        '{"depth max", 32'(DepthMax)},
        '{"DEPTH reset", 32'(CfgReset.depth)},
        '{"RHO shift", 32'(0)},
        '{"RHO mask", field(0, RhoW)},
        '{"RHO fraction bits", 32'(RhoFrac)},
        '{"RHO max", 32'(RhoMax)},
        '{"RHO reset", 32'(CfgReset.rho)},
        '{"ALPHA shift", 32'(0)},
        '{"ALPHA mask", field(0, AlphaW)},
        '{"ALPHA fraction bits", 32'(AlphaFrac)},
        '{"ALPHA reset", 32'(CfgReset.alpha)},
        '{"HALF_WIDTH shift", 32'(0)},
        '{"HALF_WIDTH mask", field(0, HalfWidthW)},
        '{"HALF_WIDTH fraction bits", 32'(CoordFrac)},
        '{"HALF_WIDTH min", 32'(HalfWidthMin)},
        '{"HALF_WIDTH reset", 32'(CfgReset.half_width_min)},
        '{"SHIFT shift", 32'(0)},
        '{"SHIFT mask", field(0, ShiftW)},
        '{"SHIFT reset", 32'(CfgReset.shift)},
        '{"PAGE shift", 32'(0)},
        '{"PAGE mask", field(0, 1)},
        '{"PAGE reset", 32'(CfgReset.page)},
        '{"LINE_PAGE shift", 32'(0)},
        '{"LINE_PAGE mask", field(0, 1)},
        '{"LINE_PAGE reset", 32'(0)},
        '{"pages", 32'(Pages)},
        '{"MASK_LO reset", CfgReset.mask[31:0]},
        '{"MASK_HI reset", CfgReset.mask[63:32]},
        '{"counter reset", 32'(0)},
        '{"counter max", field(0, CounterW)}
    };

    errors = 0;
    if (cfi_das_header_count() != expected.size()) begin
      $error("header lists %0d values, the package %0d", cfi_das_header_count(), expected.size());
      errors++;
    end else begin
      foreach (expected[i]) begin
        if (cfi_das_header_value(i) != expected[i].value) begin
          $error("%s: header %08h, package %08h", expected[i].name, cfi_das_header_value(i),
                 expected[i].value);
          errors++;
        end
      end
    end
    $display("register header: %0d values compared, %0d differ", expected.size(), errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
