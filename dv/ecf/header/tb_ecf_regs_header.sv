module tb_ecf_regs_header;
  import cfi_ecf_pkg::*;

  import "DPI-C" function int cfi_ecf_header_count();
  import "DPI-C" function int unsigned cfi_ecf_header_value(int index);

  typedef struct {
    string name;
    logic [31:0] value;
  } entry_t;

  function automatic logic [31:0] field(int unsigned lsb, int unsigned width);
    return 32'(((64'(1) << width) - 1) << lsb);
  endfunction

  initial begin
    entry_t expected[$];
    int errors;

    expected = '{
        '{"ID offset", 32'(RegId)},
        '{"CONTROL offset", 32'(RegControl)},
        '{"STATUS offset", 32'(RegStatus)},
        '{"IRQ_STATUS offset", 32'(RegIrqStatus)},
        '{"IRQ_ENABLE offset", 32'(RegIrqEnable)},
        '{"FRAMES offset", 32'(RegFrames)},
        '{"PIXELS offset", 32'(RegPixels)},
        '{"SUBSPACE offset", 32'(RegSubspace)},
        '{"RANK offset", 32'(RegRank)},
        '{"TAU offset", 32'(RegTau)},
        '{"START offset", 32'(RegStart)},
        '{"GAIN offset", 32'(RegGain)},
        '{"LAST_BLOCK offset", 32'(RegLastBlock)},
        '{"BLOCKS_DONE offset", 32'(RegBlocksDone)},
        '{"BLOCKS_DROPPED offset", 32'(RegBlocksDropped)},
        '{"STRAY_BEATS offset", 32'(RegStrayBeats)},
        '{"SATURATED offset", 32'(RegSaturated)},
        '{"RITZ base", 32'(RegRitzBase)},
        '{"RITZ stride", 32'(32'(4))},
        '{"RITZ 7", 32'(32'(RegRitzBase) + 32'(4 * 7))},
        '{"RITZ count", 32'(VectorsMax)},
        '{"RITZ value shift", 32'(0)},
        '{"RITZ value mask", 32'(field(0, RitzW))},
        '{"RITZ reset", 32'(0)},
        '{"START_BASIS base", 32'(RegStartBase)},
        '{"START_BASIS page stride", 32'(RegStartPageStride)},
        '{"START_BASIS vector stride", 32'(RegStartVectorStride)},
        '{"START_BASIS index stride", 32'(32'(4))},
        '{
            "START_BASIS last word",
            32'(
            32'(
            RegStartBase
            ) + 32'(
            RegStartPageStride
            ) + 32'(
            7
            ) * 32'(
            RegStartVectorStride
            ) + 32'(
            4 * 31
            )
            )
        },
        '{"start pages", 32'(Pages)},
        '{"start vectors", 32'(VectorsMax)},
        '{"start indices", 32'(FramesMax)},
        '{"start real shift", 32'(0)},
        '{"start real mask", 32'(field(0, StartW))},
        '{"start imaginary shift", 32'(StartW)},
        '{"start imaginary mask", 32'(field(StartW, StartW))},
        '{"start fraction bits", 32'(StartFrac)},
        '{"ID code shift", 32'(IdCodeLsb)},
        '{"ID code mask", 32'(field(IdCodeLsb, $bits(BlockCode)))},
        '{"ID major shift", 32'(IdMajorLsb)},
        '{"ID major mask", 32'(field(IdMajorLsb, $bits(VersionMajor)))},
        '{"ID minor shift", 32'(IdMinorLsb)},
        '{"ID minor mask", 32'(field(IdMinorLsb, $bits(VersionMinor)))},
        '{"ID code", 32'(BlockCode)},
        '{"ID major", 32'(VersionMajor)},
        '{"ID minor", 32'(VersionMinor)},
        '{"ID reset", 32'(BlockId)},
        '{"ID from fields", 32'(BlockId)},
        '{"CONTROL enable shift", 32'(CtrlEnableBit)},
        '{"CONTROL enable mask", 32'(field(CtrlEnableBit, 1))},
        '{"CONTROL commit shift", 32'(CtrlCommitBit)},
        '{"CONTROL commit mask", 32'(field(CtrlCommitBit, 1))},
        '{"CONTROL reset", 32'(0)},
        '{"STATUS enabled shift", 32'(StatusEnabledBit)},
        '{"STATUS enabled mask", 32'(field(StatusEnabledBit, 1))},
        '{"STATUS commit shift", 32'(StatusCommitBit)},
        '{"STATUS commit mask", 32'(field(StatusCommitBit, 1))},
        '{"STATUS block open shift", 32'(StatusBlockOpenBit)},
        '{"STATUS block open mask", 32'(field(StatusBlockOpenBit, 1))},
        '{"STATUS page 0 shift", 32'(StatusPageLsb)},
        '{"STATUS page 0 mask", 32'(field(StatusPageLsb, 1))},
        '{"STATUS page 1 shift", 32'(32'(StatusPageLsb) + 32'(1))},
        '{"STATUS page 1 mask", 32'(field(32'(StatusPageLsb) + 32'(1), 1))},
        '{"STATUS busy shift", 32'(StatusBusyBit)},
        '{"STATUS busy mask", 32'(field(StatusBusyBit, 1))},
        '{"STATUS warm shift", 32'(StatusWarmBit)},
        '{"STATUS warm mask", 32'(field(StatusWarmBit, 1))},
        '{"STATUS reset", 32'(0)},
        '{"IRQ done shift", 32'(IrqDone)},
        '{"IRQ done mask", 32'(field(IrqDone, 1))},
        '{"IRQ stopped shift", 32'(IrqStopped)},
        '{"IRQ stopped mask", 32'(field(IrqStopped, 1))},
        '{"IRQ dropped shift", 32'(IrqDropped)},
        '{"IRQ dropped mask", 32'(field(IrqDropped, 1))},
        '{"IRQ saturated shift", 32'(IrqSaturated)},
        '{"IRQ saturated mask", 32'(field(IrqSaturated, 1))},
        '{"IRQ config shift", 32'(IrqConfig)},
        '{"IRQ config mask", 32'(field(IrqConfig, 1))},
        '{"IRQ basis shift", 32'(IrqBasis)},
        '{"IRQ basis mask", 32'(field(IrqBasis, 1))},
        '{"IRQ done line mask", 32'(IrqDoneMask)},
        '{"IRQ error line mask", 32'(IrqErrorMask)},
        '{"IRQ_STATUS reset", 32'(0)},
        '{"IRQ_ENABLE reset", 32'(0)},
        '{"FRAMES shift", 32'(0)},
        '{"FRAMES mask", 32'(field(0, FramesW))},
        '{"frames min", 32'(FramesMin)},
        '{"frames max", 32'(FramesMax)},
        '{"FRAMES reset", 32'(CfgReset.frames)},
        '{"PIXELS shift", 32'(0)},
        '{"PIXELS mask", 32'(field(0, PixelsW))},
        '{"pixels min", 32'(PixelsMin)},
        '{"pixels max", 32'(PixelsMax)},
        '{"block samples max", 32'(BlockMax)},
        '{"PIXELS reset", 32'(CfgReset.pixels)},
        '{"SUBSPACE vectors shift", 32'(0)},
        '{"SUBSPACE vectors mask", 32'(field(0, VectorsW))},
        '{"SUBSPACE iterations shift", 32'(SubspaceItersLsb)},
        '{"SUBSPACE iterations mask", 32'(field(SubspaceItersLsb, ItersW))},
        '{"vectors min", 32'(VectorsMin)},
        '{"vectors max", 32'(VectorsMax)},
        '{"iterations min", 32'(ItersMin)},
        '{"iterations max", 32'(ItersMax)},
        '{"SUBSPACE reset", 32'((32'(CfgReset.iters) << SubspaceItersLsb) | 32'(CfgReset.vectors))},
        '{"RANK fixed shift", 32'(0)},
        '{"RANK fixed mask", 32'(field(0, RankW))},
        '{"RANK adaptive shift", 32'(RankAdaptiveBit)},
        '{"RANK adaptive mask", 32'(field(RankAdaptiveBit, 1))},
        '{"RANK min shift", 32'(RankMinLsb)},
        '{"RANK min mask", 32'(field(RankMinLsb, RankW))},
        '{"RANK max shift", 32'(RankMaxLsb)},
        '{"RANK max mask", 32'(field(RankMaxLsb, RankW))},
        '{
            "RANK reset",
            32'(
            (
            32'(CfgReset.rank_max) << RankMaxLsb
            ) | (
            32'(CfgReset.rank_min) << RankMinLsb
            ) | (
            32'(CfgReset.rank_mode) << RankAdaptiveBit
            ) | 32'(
            CfgReset.rank
            )
            )
        },
        '{"TAU shift", 32'(0)},
        '{"TAU mask", 32'(field(0, TauW))},
        '{"TAU reset", 32'(CfgReset.tau)},
        '{"START warm shift", 32'(StartWarmBit)},
        '{"START warm mask", 32'(field(StartWarmBit, 1))},
        '{"START page shift", 32'(StartPageBit)},
        '{"START page mask", 32'(field(StartPageBit, 1))},
        '{
            "START reset",
            32'(
            (32'(CfgReset.start_page) << StartPageBit) | (32'(CfgReset.start_mode) << StartWarmBit)
            )
        },
        '{"GAIN shift", 32'(0)},
        '{"GAIN mask", 32'(field(0, GainW))},
        '{"GAIN reset", 32'(CfgReset.gain)},
        '{"LAST_BLOCK rank shift", 32'(LastRankLsb)},
        '{"LAST_BLOCK rank mask", 32'(field(LastRankLsb, RankW))},
        '{"LAST_BLOCK zeroed shift", 32'(LastZeroLsb)},
        '{"LAST_BLOCK zeroed mask", 32'(field(LastZeroLsb, VectorsW))},
        '{"LAST_BLOCK exponent shift", 32'(LastExpLsb)},
        '{"LAST_BLOCK exponent mask", 32'(field(LastExpLsb, ExpW))},
        '{"LAST_BLOCK valid shift", 32'(LastValidBit)},
        '{"LAST_BLOCK valid mask", 32'(field(LastValidBit, 1))},
        '{"LAST_BLOCK reset", 32'(0)},
        '{"counter reset", 32'(0)},
        '{"counter max", 32'(field(0, CounterW))}
    };

    errors = 0;
    if (cfi_ecf_header_count() != expected.size()) begin
      $error("header lists %0d values, the package %0d", cfi_ecf_header_count(), expected.size());
      errors++;
    end else begin
      foreach (expected[i]) begin
        if (cfi_ecf_header_value(i) != expected[i].value) begin
          $error("%s: header %08h, package %08h", expected[i].name, cfi_ecf_header_value(i),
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
