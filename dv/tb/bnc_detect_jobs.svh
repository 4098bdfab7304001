  // job table from jobs.txt, the last column of each line is left to the testbench
  task automatic load_jobs(input string path, output job_alloc_t [NUM_JOBS-1:0] table_out,
                           output int last_column[NUM_JOBS]);
    int handle;
    int values[17];
    int index;

    table_out = '0;
    last_column = '{default: 0};
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6],
        values[7],
        values[8],
        values[9],
        values[10],
        values[11],
        values[12],
        values[13],
        values[14],
        values[15],
        values[16]
    ) == 17) begin
      index = values[0];
      table_out[index].valid = 1'b1;
      table_out[index].frame_id = frame_id_t'(values[1]);
      table_out[index].user = user_t'(index);
      table_out[index].modulation = modulation_e'(values[2]);
      table_out[index].layer_mask = NUM_LAYERS'(values[3]);
      table_out[index].last_range = 2'(values[4]);
      for (int range = 0; range < NUM_RANGES; range++) begin
        table_out[index].ranges[range].first = sc_t'(values[5+2*range]);
        table_out[index].ranges[range].last  = sc_t'(values[6+2*range]);
      end
      table_out[index].cw_base = cw_t'(values[13]);
      table_out[index].num_cw  = NUM_CW_JOB_W'(values[14]);
      table_out[index].columns = COLUMN_W'(values[15]);
      last_column[index] = values[16];
    end
    $fclose(handle);
  endtask
