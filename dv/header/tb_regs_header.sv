module tb_regs_header;
  import cfi_pkg::*;

  import "DPI-C" function int cfi_header_count();
  import "DPI-C" function int unsigned cfi_header_value(int index);

  initial begin
    logic [31:0] expected[$];
    string names[$];
    int errors;

    expected = '{
        RegId,
        RegControl,
        RegStatus,
        RegIrqStatus,
        RegIrqEnable,
        RegEnsemble,
        RegFilter,
        RegGates,
        RegBeams,
        RegGroups,
        RegKernel,
        RegPowerThresh,
        RegVarThresh,
        RegReject,
        RegFlash,
        RegGridBaseLo,
        RegGridBaseHi,
        RegLinePitch,
        RegGroupsAccepted,
        RegGroupsDropped,
        RegBeatsDiscarded,
        RegFramesDone,
        RegFlashLines,
        RegAxiErrors,
        RegCoefBase,
        RegCoefPageStride,
        RegCoefVectorStride,
        BlockId,
        32'(1) << CtrlEnableBit,
        32'(1) << CtrlCommitBit,
        32'(1) << IrqDone,
        32'(1) << IrqAborted,
        32'(1) << IrqDropped,
        32'(1) << IrqConfig,
        32'(1) << IrqCoef,
        32'(1) << IrqAxi,
        32'(IrqErrorMask),
        FilterPageBit,
        KernelLateralLsb,
        RejectTissueLsb,
        FlashCountLsb,
        StatusPageLsb,
        32'(CfgReset.ensemble),
        (32'(CfgReset.page) << FilterPageBit) | 32'(CfgReset.order),
        32'(CfgReset.gates),
        32'(CfgReset.beams),
        32'(CfgReset.groups),
        (32'(CfgReset.kernel_lateral) << KernelLateralLsb) | 32'(CfgReset.kernel_axial),
        32'(CfgReset.power_thresh),
        32'(CfgReset.var_thresh),
        (32'(CfgReset.tissue_power) << RejectTissueLsb) | 32'(CfgReset.vel_limit),
        (32'(CfgReset.flash_count) << FlashCountLsb) | 32'(CfgReset.flash_power),
        32'(CfgReset.line_pitch),
        IdCodeLsb,
        IdMajorLsb,
        IdMinorLsb,
        32'(BlockCode),
        32'(VersionMajor),
        32'(VersionMinor),
        32'(16'hFFFF) << IdCodeLsb,
        32'(8'hFF) << IdMajorLsb,
        32'(8'hFF) << IdMinorLsb,
        BlockId,
        CoefPages,
        BasisMax,
        EnsMax,
        ApbDataW / 8,
        32'(RegCoefBase) + RegCoefPageStride + 4 * RegCoefVectorStride + 4 * (EnsMax - 1),
        0,
        (64'(1) << CoefW) - 1,
        CoefFrac
    };

    errors = 0;
    if (cfi_header_count() != expected.size()) begin
      $error("header lists %0d values, the package %0d", cfi_header_count(), expected.size());
      errors++;
    end else begin
      foreach (expected[i]) begin
        if (cfi_header_value(i) != expected[i]) begin
          $error("value %0d: header %08h, package %08h", i, cfi_header_value(i), expected[i]);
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
