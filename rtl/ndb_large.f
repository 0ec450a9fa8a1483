-F ndb_files.f
