// Accuracy run with the fitted position rows

localparam string POS_FIT_BANK = "pos_fit";

task automatic test_pos_accuracy();
  int target = 10000;
  string csv;
  int status;
  void'($value$plusargs("clusters=%d", target));

  // Name the table after the seed and the process, so parallel runs never share it
  if (!$value$plusargs("accuracy_csv=%s", csv)) begin
    csv = $sformatf("build/top/pos_accuracy_seed%0d_%0d.csv", seed, aa_tb_process_id());
  end
  $display("[%0d] accuracy table %s with position columns, %0d clusters", cyc, csv, target);
  payload_mode = PAY_EMPTY;
  preload_weights(POS_FIT_BANK);
  wait_locked();
  run_crossings(12);
  csv_file = $fopen(csv, "w");
  if (csv_file == 0) begin
    tb_error($sformatf("cannot write %s", csv));
    return;
  end
  csv_position = 1;
  $fdisplay(csv_file, "rtl_eout,raw_energy,eshift,f0,f1,f2,f3,f4,f5,f6,f7,f8,f9,f10,f11,f12,f13,f14,f15,f16,f17,f18,f19,f20,f21,f22,f23,ubar,vbar,rtl_u,rtl_v");

  // Draw physics showers for half the clusters, then full occupancy
  collect_slots = 1;
  shower_gen = aa_shower_new(seed, 0);
  payload_mode = PAY_GENERATOR;
  while (csv_lines < target) begin
    wait_crossings(100);
    if (csv_lines >= target / 2 && generator_mode == 0) begin
      $display("[%0d] %0d clusters, switching to full-occupancy showers", cyc, csv_lines);
      shower_gen = aa_shower_new(seed + 1, 1);
      generator_mode = 1;
    end
    if (cyc % 14000 < 1400) $display("[%0d] %0d clusters written", cyc, csv_lines);
  end
  payload_mode = PAY_EMPTY;
  wait_crossings(11);
  collect_slots = 0;
  $fclose(csv_file);
  csv_file = 0;
  csv_position = 0;

  // Check the energy and the position against the NumPy reference
  $display("[%0d] %0d clusters in %s, running the accuracy script", cyc, csv_lines, csv);
  status = $system($sformatf("python3 dv/scripts/accuracy.py %s %s", csv, bank_path(POS_FIT_BANK)));
  if (status != 0) tb_error($sformatf("accuracy script failed with status %0d", status));

  // Check U and V against NumPy and measure the residual against the true shower position
  $display("[%0d] running the position script on %s", cyc, csv);
  status = $system($sformatf("python3 dv/scripts/fit_position.py --helper build/pos/pos_showers table --bank %s --seed %0d --table %s",
                             bank_path(POS_FIT_BANK), seed, csv));
  if (status != 0) tb_error($sformatf("position script failed with status %0d", status));
endtask

`AA_TB_TEST(pos_accuracy, 20000000)

function automatic bit known_pos_accuracy_test(string name);
  return name == "pos_accuracy";
endfunction
